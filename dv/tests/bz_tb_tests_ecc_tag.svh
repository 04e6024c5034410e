// a tag-bit miscorrection toward a line that already has an entry in the set

// The correction must write the corrected entry Invalid, so only X loses its coherence, and the
// traffic on Y is checked in full with the reference model in reset, because the model keeps X's
// entry. Where the set still ends up holding Y twice, agent and scoreboard errors raised during the
// round's traffic are printed, counted and taken back. Completion, credits and open memory accesses
// are never relaxed.

localparam int TAGDUP_SET0 = 32'h1A5;
localparam int TAGDUP_SET_STRIDE = 37;
localparam int TAGDUP_KX = 4;
localparam int TAGDUP_FILL_K = 16;
localparam int TAGDUP_MISS_K = 32;
localparam int TAGDUP_PROBE_K = 48;
localparam int TAGDUP_FILLERS = 14;
// The wait of a round's traffic stays below the watchdog of the testbench top, so that a hang is
// reported with the open requests of every agent.
localparam int TAGDUP_WAIT = 18000;

// agents: owner of Y, requesters on Y, holders of X, the probe readers and the miss requesters
localparam int TAGDUP_OWNER = 8;
localparam int TAGDUP_RU = 12;
localparam int TAGDUP_ATOMIC = 13;
localparam int TAGDUP_RS = 14;
localparam int TAGDUP_RO = 15;
localparam int TAGDUP_FILL_AGENT = 16;
localparam int TAGDUP_X0 = 40;
localparam int TAGDUP_X1 = 44;
localparam int TAGDUP_X2 = 52;
localparam int TAGDUP_X_FIRST = 41;
localparam int TAGDUP_PROBE_READER = 2;
localparam int TAGDUP_MISS_AGENT = 56;
localparam int TAGDUP_IO_WRITE_ID = 3;
localparam int TAGDUP_IO_READ_ID = 5;

// the long request on Y
localparam int TAGDUP_KIND_RU = 0;
localparam int TAGDUP_KIND_WB = 1;
localparam int TAGDUP_KIND_ATOMIC = 2;
localparam int TAGDUP_KIND_IO_WRITE = 3;
localparam int TAGDUP_KINDS = 4;

// X's entry before the injection: Unique 40, SharedPtr {40, 44}, SharedCoarse {40, 44, 52}, or
// Unique 8, the owner of Y, so that both entries of Y name the same holder
localparam int TAGDUP_X_UNIQUE = 0;
localparam int TAGDUP_X_PTR = 1;
localparam int TAGDUP_X_COARSE = 2;
localparam int TAGDUP_X_OWNER = 3;
localparam int TAGDUP_X_FORMS = 4;

function automatic string tagdup_kind_name(int kind);
  case (kind)
    TAGDUP_KIND_RU:     return "ReadUnique";
    TAGDUP_KIND_WB:     return "WriteBack";
    TAGDUP_KIND_ATOMIC: return "atomic";
    default:            return "I/O write";
  endcase
endfunction

function automatic string tagdup_form_name(int form);
  case (form)
    TAGDUP_X_UNIQUE: return "Unique 40";
    TAGDUP_X_PTR:    return "SharedPtr {40, 44}";
    TAGDUP_X_COARSE: return "SharedCoarse {40, 44, 52}";
    default:         return "Unique 8";
  endcase
endfunction

// credits and completions at the ports
int     tagdup_res_used[N];
int     tagdup_res_back[N];
int     tagdup_sh_used[N];
int     tagdup_granted[N];
int     tagdup_returned[N];
int     tagdup_link_base[6];

// the line under test, its recalls and the open time of the long request
logic [39:0] tagdup_line = '0;
bit          tagdup_watch = 0;
int          tagdup_main_agent = -1;
bit          tagdup_main_io = 0;
longint      tagdup_main_from = -1;
longint      tagdup_main_to = -1;
longint      tagdup_recall_at[$];
int          tagdup_recall_hid[$];

// a run without the injection, with the model on and nothing relaxed
bit tagdup_control = 0;

// I/O write values of the line, given to the scoreboard when the memory port writes them while the
// model, which does that otherwise, is off
logic [511:0] tagdup_io_value[$];
logic [39:0]  tagdup_aw_line[$];
logic [511:0] tagdup_w_line[$];
logic [255:0] tagdup_w_low;
bit           tagdup_w_half = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (tagdup_res_used[a]) begin
      tagdup_res_used[a] = 0;
      tagdup_res_back[a] = 0;
      tagdup_sh_used[a]  = 0;
      tagdup_granted[a]  = 0;
      tagdup_returned[a] = 0;
    end
    tagdup_aw_line.delete();
    tagdup_w_line.delete();
    tagdup_w_half = 0;
  end else begin
    if (s_req_valid) begin
      int a;
      a = int'(s_req_flit[`BZ_REQ_SRC]);
      if (s_req_flit[`BZ_REQ_SHARED]) tagdup_sh_used[a]++;
      else tagdup_res_used[a]++;
      if (tagdup_watch && tagdup_main_from < 0 && !tagdup_main_io && a == tagdup_main_agent &&
          s_req_flit[`BZ_REQ_LA] == tagdup_line)
        tagdup_main_from = cycle;
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT_RET)
      tagdup_returned[int'(s_rsp_flit[`BZ_RSP_NODE])] += int'(s_rsp_flit[`BZ_RSP_COUNT]);
    if (m_rsp_valid) begin
      int a;
      a = int'(m_rsp_flit[`BZ_RSP_NODE]);
      if ((m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP || m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT) &&
          m_rsp_flit[`BZ_RSP_RCRED])
        tagdup_res_back[a]++;
      if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT && m_rsp_flit[`BZ_RSP_GRANT]) tagdup_granted[a]++;
    end
    if (tagdup_watch && m_snp_valid && m_snp_flit[`BZ_SNP_OP] == `BZ_SNP_RECALL &&
        m_snp_flit[`BZ_SNP_LA] == tagdup_line && int'(m_snp_flit[`BZ_SNP_HID]) >= `BZ_TRK_N) begin
      tagdup_recall_at.push_back(cycle);
      tagdup_recall_hid.push_back(int'(m_snp_flit[`BZ_SNP_HID]));
    end

    // whole-line writes of the memory port, W beats paired with AWs in order
    if (m_axi_awvalid && m_axi_awready) tagdup_aw_line.push_back(m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]);
    if (m_axi_wvalid && m_axi_wready) begin
      if (!tagdup_w_half) tagdup_w_low = m_axi_wdata;
      else tagdup_w_line.push_back({m_axi_wdata, tagdup_w_low});
      tagdup_w_half = !tagdup_w_half;
    end
    while (tagdup_aw_line.size() > 0 && tagdup_w_line.size() > 0) begin
      logic [39:0] la;
      logic [511:0] value;
      la    = tagdup_aw_line.pop_front();
      value = tagdup_w_line.pop_front();
      foreach (tagdup_io_value[i]) begin
        if (la == tagdup_line && value == tagdup_io_value[i]) begin
          if (model_off) bz_tb_sb_pkg::sb_io_write(la, value);
          tagdup_io_value.delete(i);
          break;
        end
      end
    end
  end
end

function automatic int tagdup_link(int channel);
  case (channel)
    0: return u_inv_chk.req_open;
    1: return u_inv_chk.rsp_open;
    2: return u_inv_chk.dat_open;
    3: return u_inv_chk.snp_credits;
    4: return u_inv_chk.rsp_credits;
    default: return u_inv_chk.dat_credits;
  endcase
endfunction

function automatic string tagdup_link_name(int channel);
  case (channel)
    0: return "REQ credits held by the mesh";
    1: return "RSP in credits held by the mesh";
    2: return "DAT in credits held by the mesh";
    3: return "SNP credits held by the home";
    4: return "RSP out credits held by the home";
    default: return "DAT out credits held by the home";
  endcase
endfunction

// credits given back and no memory access open, at a point where every agent and the I/O port are idle
function automatic void tagdup_audit(string what);
  for (int a = 0; a < N; a++) begin
    if (tagdup_res_used[a] != tagdup_res_back[a])
      tb_error($sformatf("%s: agent %0d sent %0d reserved-credit requests and got its reserved credit back %0d times",
                         what, a, tagdup_res_used[a], tagdup_res_back[a]));
    if (tagdup_granted[a] != tagdup_sh_used[a] + tagdup_returned[a])
      tb_error($sformatf("%s: agent %0d was granted %0d shared credits, used %0d and returned %0d", what, a,
                         tagdup_granted[a], tagdup_sh_used[a], tagdup_returned[a]));
  end
  for (int c = 0; c < 6; c++)
    if (tagdup_link(c) != tagdup_link_base[c])
      tb_error($sformatf("%s: %0d %s, %0d before the first round", what, tagdup_link(c), tagdup_link_name(c),
                         tagdup_link_base[c]));
  if (u_inv_chk.writes_open != 0) tb_error($sformatf("%s: %0d AXI writes open", what, u_inv_chk.writes_open));
  for (int id = 0; id < `BZ_TRK_N + `BZ_RECALL_N; id++)
    if (u_inv_chk.read_open[id]) tb_error($sformatf("%s: AXI read open on ID %0d", what, id));
endfunction

// valid ways of the set whose tag is the line's
function automatic void tagdup_ways(int set, logic [39:0] la, output int ways[$]);
  logic [`BZ_ROW_W-1:0] row;
  ways.delete();
  row = filter_row(set);
  for (int way = 0; way < `BZ_SF_WAYS; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    if (d[`BZ_SHARERS_W+:`BZ_ST_W] != `BZ_ST_INV && d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W] == la[39:`BZ_SET_BITS+4])
      ways.push_back(way);
  end
endfunction

function automatic string tagdup_entry_text(int set, int way);
  logic [`BZ_ROW_W-1:0] row;
  logic [`BZ_ENT_DATA_W-1:0] d;
  row = filter_row(set);
  d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
  return $sformatf("way %0d state %0d sharers %h", way, d[`BZ_SHARERS_W+:`BZ_ST_W], d[`BZ_SHARERS_W-1:0]);
endfunction

// X's lookups before the injecting one
task automatic tagdup_place_x(logic [39:0] x, int form);
  case (form)
    TAGDUP_X_UNIQUE, TAGDUP_X_OWNER: op(TAGDUP_X_FIRST, CMD_RD_UNIQUE, x);
    TAGDUP_X_PTR: op(TAGDUP_X0, CMD_RD_SHARED, x);
    default: begin
      op(TAGDUP_X0, CMD_RD_SHARED, x);
      op(TAGDUP_X1, CMD_RD_SHARED, x);
    end
  endcase
endtask

// the injecting lookup, which hits X's entry and changes it
task automatic tagdup_inject_x(logic [39:0] x, int form);
  case (form)
    TAGDUP_X_UNIQUE: op(TAGDUP_X0, CMD_RD_UNIQUE, x);
    TAGDUP_X_OWNER: op(TAGDUP_OWNER, CMD_RD_UNIQUE, x);
    TAGDUP_X_PTR: op(TAGDUP_X1, CMD_RD_SHARED, x);
    default: op(TAGDUP_X2, CMD_RD_SHARED, x);
  endcase
endtask

// Y modified at its owner
task automatic tagdup_place_y(logic [39:0] y);
  op(TAGDUP_OWNER, CMD_RD_UNIQUE, y);
  op(TAGDUP_OWNER, CMD_STORE, y);
endtask

// fourteen more lines, each held by two agents, fill the set and stay out of the single-holder class
task automatic tagdup_fill(int set);
  for (int k = 0; k < TAGDUP_FILLERS; k++) begin
    push(TAGDUP_FILL_AGENT + 2 * (k % 12), CMD_RD_SHARED, line_in_set(set, TAGDUP_FILL_K + k));
    push(TAGDUP_FILL_AGENT + 2 * (k % 12) + 1, CMD_RD_SHARED, line_in_set(set, TAGDUP_FILL_K + k));
  end
  wait_idle();
endtask

task automatic tagdup_clear_delays();
  snoop_delay_extra[TAGDUP_OWNER] = 0;
  rsp_delay_extra[TAGDUP_RU] = 0;
  rsp_delay_extra[TAGDUP_ATOMIC] = 0;
  u_mesh.rsp_hold[TAGDUP_OWNER] = 0;
  bz_tb_agent_pkg::models[TAGDUP_ATOMIC].atomic_data_hold = 0;
endtask

task automatic tagdup_io_write_after(logic [39:0] y, logic [511:0] value, int delay, bit main);
  bz_tb_io_pkg::bz_tb_io_txn t;
  repeat (delay) @(posedge clk);
  tagdup_io_value.push_back(value);
  t = io_write(TAGDUP_IO_WRITE_ID, y, value);
  if (main) begin
    tagdup_main_from = cycle;
    while (!t.done && !t.lost) @(posedge clk);
    tagdup_main_to = cycle;
  end
endtask

task automatic tagdup_io_read_after(logic [39:0] y, int delay);
  bz_tb_io_pkg::bz_tb_io_txn t;
  repeat (delay) @(posedge clk);
  t = io_read(TAGDUP_IO_READ_ID, y);
endtask

// end of the long request of an agent: its last result for the line
function automatic longint tagdup_done_at(int a, logic [39:0] la);
  for (int i = result_q[a].size() - 1; i >= 0; i--) if (result_q[a][i].la == la) return result_q[a][i].done;
  return -1;
endfunction

int tagdup_overlaps = 0;
int tagdup_recalled = 0;
int tagdup_relaxed_tb = 0;
int tagdup_relaxed_sb = 0;

task automatic tagdup_round(int round, int kind, bit x_first, int form, int tag_bit, int gap, int hold, int misses);
  logic [39:0] x;
  logic [39:0] y;
  logic [6:0] mask;
  int set;
  int ways_x[$];
  int ways_y[$];
  int way_y;
  string entry_y;
  bit twice;
  int tb_before;
  int sb_before;
  int tb_raised;
  int sb_raised;
  int lead;
  int follow;
  int overlap;
  string what;
  string copies;
  bit ok;

  set  = (TAGDUP_SET0 + round * TAGDUP_SET_STRIDE) % SETS;
  x    = line_in_set(set, TAGDUP_KX);
  y    = line_in_set(set, TAGDUP_KX ^ (1 << tag_bit));
  mask = data_bit_mask(`BZ_SHARERS_W + `BZ_ST_W + tag_bit);
  what = $sformatf("round %0d (set %h, X %h as %s, Y %h modified at agent %0d, %s placed first, tag bit %0d, mask %h, %s, gap %0d, hold %0d, %0d misses)",
                   round, set, x, tagdup_form_name(form), y, TAGDUP_OWNER, x_first ? "X" : "Y", tag_bit, mask,
                   tagdup_kind_name(kind), gap, hold, misses);
  $display("[%0d] %s", cycle, what);

  // X and Y in the first two ways, the set filled, and X's last lookup writes the injected entry
  if (x_first) begin
    tagdup_place_x(x, form);
    tagdup_place_y(y);
  end else begin
    tagdup_place_y(y);
    tagdup_place_x(x, form);
  end
  tagdup_fill(set);
  if (!tagdup_control) apb_wr(12'h028, arm_value(mask));
  tagdup_inject_x(x, form);
  if (!tagdup_control) expect_reg(12'h028, {25'd0, mask}, {what, ", ECC_INJ after the injection"});
  tagdup_ways(set, x, ways_x);
  tagdup_ways(set, y, ways_y);
  if (ways_x.size() != 1 || ways_y.size() != 1) begin
    tb_error($sformatf("%s: test setup: %0d entries of X and %0d of Y in the set after the injection", what,
                       ways_x.size(), ways_y.size()));
    return;
  end
  way_y   = ways_y[0];
  entry_y = tagdup_entry_text(set, way_y);

  // the next read of the set corrects X's entry to Y's tag, which must leave it Invalid
  op(TAGDUP_PROBE_READER, CMD_RD_ONCE, line_in_set(set, TAGDUP_PROBE_K));
  if (tagdup_control) expect_reg(12'h020, 32'h0, {what, ", ECC_COUNT without an injection"});
  else expect_one_single(x, ways_x[0], what);
  tagdup_ways(set, x, ways_x);
  tagdup_ways(set, y, ways_y);
  twice = !tagdup_control && ways_y.size() > 1;
  copies = "";
  foreach (ways_y[i]) copies = {copies, " ", tagdup_entry_text(set, ways_y[i])};
  if (ways_x.size() != (tagdup_control ? 1 : 0) || ways_y.size() != 1 || ways_y[0] != way_y ||
      tagdup_entry_text(set, way_y) != entry_y)
    tb_error($sformatf("%s: %0d entries of X and %0d of Y after the probe read (Y:%s), expected %0s and Y's own entry alone (%s)",
                       what, ways_x.size(), ways_y.size(), copies, tagdup_control ? "X's entry" : "none of X",
                       entry_y));
  if (tagdup_control)
    $display("[%0d] round %0d: no injection, X and Y in set %h, Y in %s", cycle, round, set, entry_y);
  else
    $display("[%0d] round %0d: after the correction set %h holds %0d entries of X and %0d of Y:%s", cycle, round, set,
             ways_x.size(), ways_y.size(), copies);

  // the traffic, during which coherence errors are relaxed
  tb_before = tb_errors;
  sb_before = bz_tb_sb_pkg::sb_errors;
  tagdup_line = y;
  tagdup_recall_at.delete();
  tagdup_recall_hid.delete();
  tagdup_io_value.delete();
  tagdup_main_from = -1;
  tagdup_main_to = -1;
  tagdup_main_io = kind == TAGDUP_KIND_IO_WRITE;
  tagdup_main_agent = kind == TAGDUP_KIND_RU ? TAGDUP_RU : kind == TAGDUP_KIND_WB ? TAGDUP_OWNER :
      kind == TAGDUP_KIND_ATOMIC ? TAGDUP_ATOMIC : -1;
  tagdup_watch = 1;

  // a negative gap sends the misses first
  lead   = gap < 0 ? -gap : 0;
  follow = lead + (gap > 0 ? gap : 0) + 8;
  case (kind)
    TAGDUP_KIND_RU: begin
      snoop_delay_extra[TAGDUP_OWNER] = hold / 2;
      rsp_delay_extra[TAGDUP_RU] = hold;
      if (lead > 0) push(TAGDUP_RU, CMD_WAIT, y, lead);
      push(TAGDUP_RU, CMD_RD_UNIQUE, y);
    end
    TAGDUP_KIND_WB: begin
      u_mesh.rsp_hold[TAGDUP_OWNER] = hold;
      if (lead > 0) push(TAGDUP_OWNER, CMD_WAIT, y, lead);
      push(TAGDUP_OWNER, CMD_WRITEBACK, y);
    end
    TAGDUP_KIND_ATOMIC: begin
      snoop_delay_extra[TAGDUP_OWNER] = hold / 2;
      rsp_delay_extra[TAGDUP_ATOMIC] = hold;
      bz_tb_agent_pkg::models[TAGDUP_ATOMIC].atomic_data_hold = hold / 2;
      if (lead > 0) push(TAGDUP_ATOMIC, CMD_WAIT, y, lead);
      push_atomic(TAGDUP_ATOMIC, y, `BZ_AOP_ADD, 1, 8, 64'h1);
    end
    default: begin
      snoop_delay_extra[TAGDUP_OWNER] = hold;
      fork
        tagdup_io_write_after(y, io_pattern(y, 2 * round), lead, 1);
      join_none
    end
  endcase

  // misses of fresh lines of the full set
  for (int j = 0; j < misses; j++) begin
    push(TAGDUP_MISS_AGENT + j, CMD_WAIT, y, (gap > 0 ? gap : 0) + 5 * j);
    push(TAGDUP_MISS_AGENT + j, j % 2 == 0 ? CMD_RD_UNIQUE : CMD_RD_SHARED,
         line_in_set(set, TAGDUP_MISS_K + j));
  end

  // the other kinds queued behind on Y
  push(TAGDUP_RS, CMD_WAIT, y, follow);
  push(TAGDUP_RS, CMD_RD_SHARED, y);
  push(TAGDUP_RO, CMD_WAIT, y, follow + 2);
  push(TAGDUP_RO, CMD_RD_ONCE, y);
  if (kind != TAGDUP_KIND_ATOMIC) begin
    push(TAGDUP_ATOMIC, CMD_WAIT, y, follow + 4);
    push_atomic(TAGDUP_ATOMIC, y, `BZ_AOP_ADD, 1, 16, 64'h100);
  end
  if (kind != TAGDUP_KIND_RU) begin
    push(TAGDUP_RU, CMD_WAIT, y, follow + 6);
    push(TAGDUP_RU, CMD_RD_UNIQUE, y);
  end
  fork
    tagdup_io_read_after(y, follow + 3);
  join_none
  if (kind != TAGDUP_KIND_IO_WRITE) begin
    fork
      tagdup_io_write_after(y, io_pattern(y, 2 * round + 1), follow + 8, 0);
    join_none
  end

  // every request completes and every burst is answered
  repeat (follow + 20) @(posedge clk);
  wait_idle(TAGDUP_WAIT);
  u_io.wait_all(ok, TAGDUP_WAIT);
  if (!ok) begin
    tb_error($sformatf("%s: the I/O port did not finish", what));
    finish_test();
  end
  wait_idle(TAGDUP_WAIT);
  tagdup_watch = 0;
  if (!tagdup_main_io) begin
    tagdup_main_to = tagdup_done_at(tagdup_main_agent, y);
    // a WriteBack is open until its data is in memory, a few tens of cycles after its SendData
    if (kind == TAGDUP_KIND_WB && tagdup_main_to >= 0) tagdup_main_to += 50;
  end

  // relaxed only with Y held twice, where Y's coherence is already lost
  tb_raised = tb_errors - tb_before;
  sb_raised = int'(bz_tb_sb_pkg::sb_errors) - sb_before;
  if (twice) begin
    tb_errors = tb_before;
    bz_tb_sb_pkg::sb_errors = sb_before;
  end
  if (twice) begin
    tagdup_relaxed_tb += tb_raised;
    tagdup_relaxed_sb += sb_raised;
  end

  overlap = 0;
  foreach (tagdup_recall_at[i])
    if (tagdup_main_from >= 0 && tagdup_recall_at[i] >= tagdup_main_from &&
        (tagdup_main_to < 0 || tagdup_recall_at[i] <= tagdup_main_to))
      overlap++;
  if (tagdup_recall_at.size() > 0) tagdup_recalled++;
  if (overlap > 0) tagdup_overlaps++;
  tagdup_ways(set, y, ways_y);
  copies = "";
  foreach (ways_y[i]) copies = {copies, " ", tagdup_entry_text(set, ways_y[i])};
  $display("[%0d] round %0d: %s of Y open from %0d to %0d, %0d SnpRecall of Y from recall entries (%0d while it was open), %0d entries of Y left:%s",
           cycle, round, tagdup_kind_name(kind), tagdup_main_from, tagdup_main_to, tagdup_recall_at.size(), overlap,
           ways_y.size(), copies);
  $display("[%0d] round %0d: %0d agent errors and %0d scoreboard errors raised during the traffic%s", cycle, round,
           tb_raised, sb_raised, twice ? ", relaxed because Y was held twice" : "");

  // never relaxed: credits and memory accesses
  tagdup_audit(what);
  tagdup_clear_delays();
  apb_wr(12'h040, 32'h0000_0003);
endtask

// One round for each combination of X's form (from the given forms) and the line placed first, in
// an order and with tag bits, gaps, holds and miss counts drawn from the seed, all with one kind of
// long request on Y.
task automatic test_ecc_miscorrect_tag(int kind, int forms[$]);
  int order[$];
  int gaps[6] = '{-20, 4, 16, 40, 120, 300};
  int holds[3] = '{150, 400, 900};
  int rounds;
  tagdup_control = $test$plusargs("tagdup_control");
  model_off = !tagdup_control || $test$plusargs("tagdup_model_off");
  mem_lat_min = 20;
  mem_lat_max = 200;
  wait_home_ready();
  wait_idle();
  for (int c = 0; c < 6; c++) tagdup_link_base[c] = tagdup_link(c);
  tagdup_audit("before the first round");
  foreach (forms[f]) for (int first = 0; first < 2; first++) order.push_back(2 * forms[f] + first);
  for (int i = order.size() - 1; i > 0; i--) begin
    int j;
    int swap;
    j = int'(rnd(i + 1));
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  rounds = order.size();
  for (int round = 0; round < rounds; round++)
    tagdup_round(round, kind, order[round] % 2 == 1, order[round] / 2, int'(rnd(4)), gaps[rnd(6)], holds[rnd(3)],
                 2 + int'(rnd(3)));
  $display("tag duplicate, %s: %0d rounds, a recall entry snooped Y in %0d, while the %s was open in %0d; %0d agent and %0d scoreboard errors relaxed",
           tagdup_kind_name(kind), rounds, tagdup_recalled, tagdup_kind_name(kind), tagdup_overlaps, tagdup_relaxed_tb,
           tagdup_relaxed_sb);
endtask

int tagdup_all_forms[$] = '{TAGDUP_X_UNIQUE, TAGDUP_X_PTR, TAGDUP_X_COARSE, TAGDUP_X_OWNER};
int tagdup_other_forms[$] = '{TAGDUP_X_UNIQUE, TAGDUP_X_PTR, TAGDUP_X_COARSE};
int tagdup_owner_form[$] = '{TAGDUP_X_OWNER, TAGDUP_X_OWNER};

// one call of the test task, because each call is inlined into the group's coroutine
task automatic run_test_ecc_tag(string name, output bit found);
  int kind;
  int forms[$];
  found = 1;
  forms = tagdup_all_forms;
  case (name)
    "ecc_miscorrect_tag_read_unique": kind = TAGDUP_KIND_RU;
    "ecc_miscorrect_tag_atomic": kind = TAGDUP_KIND_ATOMIC;
    "ecc_miscorrect_tag_io_write": kind = TAGDUP_KIND_IO_WRITE;
    // the WriteBack with X as Unique 8, the owner of Y, runs apart
    "ecc_miscorrect_tag_writeback": begin
      kind  = TAGDUP_KIND_WB;
      forms = tagdup_other_forms;
    end
    "ecc_miscorrect_tag_writeback_same_owner": begin
      kind  = TAGDUP_KIND_WB;
      forms = tagdup_owner_form;
    end
    default: found = 0;
  endcase
  if (found) test_ecc_miscorrect_tag(kind, forms);
endtask
