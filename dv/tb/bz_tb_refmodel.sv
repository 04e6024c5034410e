`include "bz_defs.vh"

// The monitor decodes only the flit fields it checks, and it updates its model
// in program order within one clock edge.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

// The model is a class so that its methods are compiled once rather than
// inlined at every call, and it sits beside the monitor that drives it.
/* verilator lint_off DECLFILENAME */
class bz_tb_ref_model;

  localparam int AGENTS = `BZ_AGENTS;
  localparam int TRACKERS = `BZ_TRK_N;
  localparam int RECALLS = `BZ_RECALL_N;
  localparam int POOL = `BZ_RB_SH_N;
  localparam int POOL_PER_AGENT = `BZ_SH_MAX_PER_AGENT;
  localparam int GRANT_WINDOW = 64;
  localparam int TAKE_SKEW = 8;

  typedef logic [`BZ_LA_W-1:0] la_t;
  typedef logic [AGENTS-1:0] agents_t;

  // filter entry as {state, sharers}
  typedef logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry_t;
  localparam entry_t ENTRY_INV = '0;

  // request kinds
  localparam int K_ERR = 0;
  localparam int K_MEMRD = 1;
  localparam int K_FWD = 2;
  localparam int K_INVRD = 3;
  localparam int K_INVCOMP = 4;
  localparam int K_SENDDATA = 5;
  localparam int K_COMP = 6;
  localparam int K_UNSUPPORTED = 7;

  localparam logic [`BZ_SNPOP_W-1:0] SNP_NONE = 3'd7;

  typedef struct {
    int unsigned seq;
    longint      accepted;
    int          agent;
    int          txn;
    logic [`BZ_OP_W-1:0] op;
    la_t         la;
    bit          shared;
    bit          in_line;

    // prediction from the lookup
    bit     active;
    int     kind;
    logic [1:0] grant;
    bit     need_ack;
    entry_t entry_before;
    entry_t entry_after;
    logic [`BZ_SNPOP_W-1:0] snp_op;
    int     owner;
    agents_t snp_owed;

    // progress
    bit      released;
    bit      outputs_seen;
    bit      hid_valid;
    int      hid;
    agents_t snp_sent;
    agents_t snp_acked;
    agents_t data_owed;
    agents_t data_got;
    bit      fwd_resp;
    bit      fwded;
    bit      wbb;
    logic [1:0] fwd_beats;
    bit      rd_owed;
    bit      rd_seen;
    logic [1:0] rd_err;
    logic [1:0] rsp_beats;
    logic [1:0] rsp_err;
    bit      rsp_done;
    bit      ack_seen;
    logic [1:0] wb_beats;
    bit      wb_done;
  } req_t;

  typedef struct {
    la_t     la;
    int      hid;
    agents_t allowed;
    agents_t minimum;
    agents_t sent;
    agents_t acked;
    agents_t data_owed;
    agents_t data_got;
  } recall_t;

  typedef struct {
    la_t        la;
    int         id;
    int unsigned beats;
    logic [511:0] data;
  } axi_write_t;

  // model state
  longint cycle;
  int unsigned next_seq;
  int unsigned next_recall;
  bit trace;
  bit stray_ok;

  req_t    reqs[int];
  int      agent_open[AGENTS][$];
  int      line_chain[la_t][$];
  entry_t  filter[la_t];
  entry_t  line_barrier[la_t];
  recall_t recalls[int];
  int      recall_of_line[la_t];
  int      recall_of_hid[int];

  // inbound matching, key = hid * AGENTS + node
  int           snoop_req[int];
  int           snoop_recall[int];
  bit           stray_snoop[int];
  int           ack_wait[int];
  int           wb_wait[int];
  int           hid_req[int];
  logic [511:0] beat_data[int];
  logic [1:0]   beat_mask[int];
  la_t          snoop_line_busy[logic [`BZ_AGENT_W+`BZ_LA_W-1:0]];

  // credits
  bit          reserved_held[AGENTS];
  int          reserved_owed[AGENTS];
  int          shared_unused[AGENTS];
  bit          more_flag[AGENTS];
  int          more_stale[AGENTS];
  longint      more_cycle[AGENTS];
  int          rsp_link_credits;

  // memory traffic
  int           read_of_id[int];
  int           read_beat[int];
  la_t          write_addr_q[$];
  int           write_id_q[$];
  logic [511:0] write_data_q[$];
  bit           write_full_q[$];
  logic [511:0] write_cur;
  logic [63:0]  write_strb_cur;
  int           write_beat_cur;
  logic [511:0] write_expect[la_t][$];
  int           write_expect_hid[la_t][$];

`include "bz_tb_ref_atomic.svh"
`include "bz_tb_ref_sync.svh"


  // helpers
  function automatic string op_name(logic [`BZ_OP_W-1:0] op);
    case (op)
      0: return "ReadShared";
      1: return "ReadUnique";
      2: return "Upgrade";
      3: return "ReadOnce";
      4: return "WriteBack";
      5: return "Evict";
      6: return "Atomic";
      7: return "Sync";
      8: return "I/O read";
      9: return "I/O full write";
      10: return "I/O partial write";
      11: return "drain";
      12: return "sync cancel";
      default: return $sformatf("op%0d", op);
    endcase
  endfunction

  function automatic string snoop_name(logic [`BZ_SNPOP_W-1:0] op);
    case (op)
      0: return "SnpFwdShared";
      1: return "SnpFwdUnique";
      2: return "SnpFwdOnce";
      3: return "SnpInv";
      4: return "SnpCopy";
      5: return "SnpRecall";
      default: return $sformatf("snp%0d", op);
    endcase
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      K_ERR: return "error Comp";
      K_MEMRD: return "memory read";
      K_FWD: return "forward";
      K_INVRD: return "invalidate and read";
      K_INVCOMP: return "invalidate and Comp";
      K_SENDDATA: return "SendData";
      K_COMP: return "Comp";
      K_IORD: return "I/O read";
      K_IOWR: return "I/O write";
      K_ATOMIC: return "atomic";
      default: return "unsupported";
    endcase
  endfunction

  function automatic string entry_name(entry_t entry);
    logic [`BZ_SHARERS_W-1:0] sharers;
    sharers = entry[`BZ_SHARERS_W-1:0];
    case (entry[`BZ_SHARERS_W+:`BZ_ST_W])
      `BZ_ST_UNIQUE: return $sformatf("Unique %0d", sharers[`BZ_SHARERS_PTR0]);
      `BZ_ST_PTR:
      if (sharers[`BZ_SHARERS_PTR1_V])
        return $sformatf("SharedPtr {%0d, %0d}", sharers[`BZ_SHARERS_PTR0], sharers[`BZ_SHARERS_PTR1]);
      else return $sformatf("SharedPtr {%0d}", sharers[`BZ_SHARERS_PTR0]);
      `BZ_ST_COARSE: return $sformatf("SharedCoarse %04h", sharers[`BZ_SHARERS_VEC]);
      default: return "Invalid";
    endcase
  endfunction

  function automatic string req_name(int id);
    return $sformatf("%s agent %0d txn %0d line %010h (request %0d)", op_name(reqs[id].op),
                     reqs[id].agent, reqs[id].txn, reqs[id].la, reqs[id].seq);
  endfunction

  function automatic void model_error(string msg);
    bz_tb_sb_pkg::sb_error($sformatf("refmodel: %s", msg));
  endfunction

  function automatic void stray(string msg);
    if (stray_ok) $display("refmodel: %0t note: %s", $time, msg);
    else model_error(msg);
  endfunction

  function automatic int key(int hid, int node);
    return hid * AGENTS + node;
  endfunction

  function automatic logic [`BZ_SLICE_W-1:0] slice_of(la_t la);
    logic [`BZ_SLICE_W-1:0] slice;
    slice = '0;
    for (int group = 0; group < `BZ_LA_W / `BZ_SLICE_W; group++) slice ^= la[`BZ_SLICE_W*group+:`BZ_SLICE_W];
    return slice;
  endfunction

  // filter entry arithmetic
  function automatic logic [`BZ_ST_W-1:0] entry_state(entry_t entry);
    return entry[`BZ_SHARERS_W+:`BZ_ST_W];
  endfunction

  function automatic int entry_ptr0(entry_t entry);
    return int'(entry[`BZ_SHARERS_PTR0]);
  endfunction

  function automatic int entry_ptr1(entry_t entry);
    return int'(entry[`BZ_SHARERS_PTR1]);
  endfunction

  function automatic bit entry_ptr1_valid(entry_t entry);
    return entry[`BZ_SHARERS_PTR1_V];
  endfunction

  function automatic entry_t make_unique(int agent);
    entry_t entry;
    entry = '0;
    entry[`BZ_SHARERS_W+:`BZ_ST_W] = `BZ_ST_UNIQUE;
    entry[`BZ_SHARERS_PTR0] = agent[`BZ_AGENT_W-1:0];
    return entry;
  endfunction

  function automatic entry_t make_ptr(int first, int second, bit second_valid);
    entry_t entry;
    entry = '0;
    entry[`BZ_SHARERS_W+:`BZ_ST_W] = `BZ_ST_PTR;
    entry[`BZ_SHARERS_PTR0] = first[`BZ_AGENT_W-1:0];
    if (second_valid) begin
      entry[`BZ_SHARERS_PTR1] = second[`BZ_AGENT_W-1:0];
      entry[`BZ_SHARERS_PTR1_V] = 1'b1;
    end
    return entry;
  endfunction

  function automatic entry_t make_coarse(logic [`BZ_GROUPS-1:0] groups);
    entry_t entry;
    entry = '0;
    entry[`BZ_SHARERS_W+:`BZ_ST_W] = `BZ_ST_COARSE;
    entry[`BZ_SHARERS_VEC] = groups;
    return entry;
  endfunction

  function automatic logic [`BZ_GROUPS-1:0] group_bit(int agent);
    return `BZ_GROUPS'(1) << (agent / 4);
  endfunction

  function automatic agents_t holders(entry_t entry);
    agents_t set;
    set = '0;
    case (entry_state(entry))
      `BZ_ST_UNIQUE: set[entry_ptr0(entry)] = 1'b1;
      `BZ_ST_PTR: begin
        set[entry_ptr0(entry)] = 1'b1;
        if (entry_ptr1_valid(entry)) set[entry_ptr1(entry)] = 1'b1;
      end
      `BZ_ST_COARSE: begin
        for (int group = 0; group < `BZ_GROUPS; group++) begin
          if (entry[group]) set[4*group+:4] = 4'hf;
        end
      end
      default: ;
    endcase
    return set;
  endfunction

  function automatic bit names_pointer(entry_t entry, int agent);
    if (entry_state(entry) != `BZ_ST_PTR) return 0;
    if (entry_ptr0(entry) == agent) return 1;
    return entry_ptr1_valid(entry) && entry_ptr1(entry) == agent;
  endfunction

  function automatic entry_t add_sharer(entry_t entry, int agent);
    case (entry_state(entry))
      `BZ_ST_UNIQUE: begin
        if (entry_ptr0(entry) == agent) return entry;
        return make_ptr(entry_ptr0(entry), agent, 1);
      end
      `BZ_ST_PTR: begin
        if (names_pointer(entry, agent)) return entry;
        if (!entry_ptr1_valid(entry)) return make_ptr(entry_ptr0(entry), agent, 1);
        return make_coarse(group_bit(entry_ptr0(entry)) | group_bit(entry_ptr1(entry)) | group_bit(agent));
      end
      `BZ_ST_COARSE: return make_coarse(entry[`BZ_SHARERS_VEC] | group_bit(agent));
      default: return make_unique(agent);
    endcase
  endfunction

  function automatic entry_t remove_agent(entry_t entry, int agent);
    case (entry_state(entry))
      `BZ_ST_UNIQUE: if (entry_ptr0(entry) == agent) return ENTRY_INV;
      `BZ_ST_PTR: begin
        if (entry_ptr0(entry) == agent) begin
          if (!entry_ptr1_valid(entry)) return ENTRY_INV;
          return make_ptr(entry_ptr1(entry), 0, 0);
        end
        if (entry_ptr1_valid(entry) && entry_ptr1(entry) == agent) return make_ptr(entry_ptr0(entry), 0, 0);
      end
      default: ;
    endcase
    return entry;
  endfunction

  function automatic entry_t filter_get(la_t la);
    return filter.exists(la) ? filter[la] : ENTRY_INV;
  endfunction

  function automatic void filter_set(la_t la, entry_t entry);
    if (entry_state(entry) == `BZ_ST_INV) filter.delete(la);
    else filter[la] = entry;
  endfunction

  // line chains
  function automatic int line_head(la_t la);
    if (!line_chain.exists(la) || line_chain[la].size() == 0) return -1;
    return line_chain[la][0];
  endfunction

  function automatic void predict(int id);
    entry_t entry;
    entry_t after;
    int agent;
    logic [`BZ_ST_W-1:0] state;
    int owner;
    entry = filter_get(reqs[id].la);
    agent = reqs[id].agent;
    state = entry_state(entry);
    owner = entry_ptr0(entry);
    after = entry;

    reqs[id].active    = 1;
    reqs[id].entry_before    = entry;
    reqs[id].kind      = K_MEMRD;
    reqs[id].grant     = `BZ_GRANT_E;
    reqs[id].need_ack  = 1;
    reqs[id].snp_op    = SNP_NONE;
    reqs[id].owner     = -1;
    reqs[id].snp_owed  = '0;
    reqs[id].snp_sent  = '0;
    reqs[id].snp_acked = '0;
    reqs[id].data_owed = '0;
    reqs[id].data_got  = '0;
    reqs[id].fwd_resp  = 0;
    reqs[id].fwded     = 0;
    reqs[id].wbb       = 0;
    reqs[id].fwd_beats = '0;
    reqs[id].rd_owed   = 0;
    reqs[id].rd_seen   = 0;
    reqs[id].rd_err    = '0;
    reqs[id].rsp_beats = '0;
    reqs[id].rsp_err   = '0;
    reqs[id].rsp_done  = 0;
    reqs[id].ack_seen  = 0;
    reqs[id].wb_beats  = '0;
    reqs[id].wb_done   = 0;

    case (reqs[id].op)
      `BZ_OP_RD_SHARED: begin
        if (state == `BZ_ST_UNIQUE && owner != agent) begin
          reqs[id].kind = K_FWD;
          reqs[id].snp_op = `BZ_SNP_FWD_SHARED;
          reqs[id].grant = `BZ_GRANT_S;
          after = make_ptr(owner, agent, 1);
        end else if (state == `BZ_ST_PTR || state == `BZ_ST_COARSE) begin
          reqs[id].grant = `BZ_GRANT_S;
          after = add_sharer(entry, agent);
        end else begin
          after = make_unique(agent);
        end
      end
      `BZ_OP_RD_UNIQUE, `BZ_OP_UPGRADE: begin
        after = make_unique(agent);
        if (state == `BZ_ST_UNIQUE && owner != agent) begin
          reqs[id].kind = K_FWD;
          reqs[id].snp_op = `BZ_SNP_FWD_UNIQUE;
        end else if (state == `BZ_ST_PTR || state == `BZ_ST_COARSE) begin
          reqs[id].snp_op = `BZ_SNP_INV;
          reqs[id].snp_owed = holders(entry);
          reqs[id].snp_owed[agent] = 1'b0;
          if (reqs[id].op == `BZ_OP_UPGRADE && names_pointer(entry, agent)) reqs[id].kind = K_INVCOMP;
          else if (reqs[id].snp_owed != '0) reqs[id].kind = K_INVRD;
        end
      end
      `BZ_OP_RD_ONCE: begin
        reqs[id].grant = `BZ_GRANT_COPY;
        if (state == `BZ_ST_UNIQUE && owner != agent) begin
          reqs[id].kind = K_FWD;
          reqs[id].snp_op = `BZ_SNP_FWD_ONCE;
        end
      end
      `BZ_OP_ATOMIC, `BZ_OP_SYNC, `BZ_OP_SYNC_CANCEL: begin
        reqs[id].kind     = K_ATOMIC;
        reqs[id].grant    = `BZ_GRANT_COPY;
        reqs[id].need_ack = !atomics[id].sync;
        reqs[id].snp_op   = `BZ_SNP_RECALL;
        reqs[id].snp_owed = holders(entry);
        reqs[id].rd_owed  = 1;
        after = ENTRY_INV;
        atomic_start(id);
      end
      `BZ_OP_WRITEBACK: begin
        reqs[id].need_ack = 0;
        if (state == `BZ_ST_UNIQUE && owner == agent) begin
          reqs[id].kind = K_SENDDATA;
          after = ENTRY_INV;
        end else begin
          reqs[id].kind = K_COMP;
          after = remove_agent(entry, agent);
        end
      end
      default: begin
        reqs[id].need_ack = 0;
        reqs[id].kind = K_COMP;
        after = remove_agent(entry, agent);
      end
    endcase
    if (drain_refused(id)) begin
      reqs[id].kind     = K_ERR;
      reqs[id].need_ack = 0;
      reqs[id].snp_op   = SNP_NONE;
      reqs[id].snp_owed = '0;
      after = entry;
    end

    if (reqs[id].kind == K_FWD) begin
      reqs[id].owner = owner;
      reqs[id].snp_owed[owner] = 1'b1;
    end
    if (reqs[id].kind == K_MEMRD || reqs[id].kind == K_INVRD) reqs[id].rd_owed = 1;
    reqs[id].entry_after = after;
    filter_set(reqs[id].la, after);
    if (trace) begin
      $display("refmodel: %0t predict %s at %s: %s, filter after %s", $time, req_name(id),
               entry_name(entry), kind_name(reqs[id].kind), entry_name(after));
    end
  endfunction

  function automatic bit release_ready(int id);
    if (reqs[id].snp_acked != reqs[id].snp_owed) return 0;
    if ((reqs[id].data_got & reqs[id].data_owed) != reqs[id].data_owed) return 0;
    if (reqs[id].kind == K_FWD && !reqs[id].fwd_resp) return 0;
    if (reqs[id].need_ack && !reqs[id].ack_seen) return 0;
    if (reqs[id].kind == K_SENDDATA && !reqs[id].wb_done) return 0;
    if (!io_release_ready(id)) return 0;
    if (!sync_release_ready(id)) return 0;
    return 1;
  endfunction

  function automatic void finish_if_complete(int id);
    int agent;
    if (!reqs.exists(id) || !reqs[id].released || !reqs[id].rsp_done) return;
    agent = reqs[id].agent;
    if (agent >= 0) begin
      foreach (agent_open[agent][index]) begin
        if (agent_open[agent][index] == id) begin
          agent_open[agent].delete(index);
          break;
        end
      end
    end
    if (reqs[id].hid_valid && hid_req.exists(reqs[id].hid) && hid_req[reqs[id].hid] == id)
      hid_req.delete(reqs[id].hid);
    if (atomics.exists(id)) atomics.delete(id);
    if (trace) $display("refmodel: %0t complete %s", $time, req_name(id));
    io_finish_req(id);
    reqs.delete(id);
  endfunction

  function automatic void release_request(int id);
    la_t la;
    la = reqs[id].la;
    reqs[id].released = 1;
    if (line_head(la) == id) void'(line_chain[la].pop_front());
    if (line_chain.exists(la) && line_chain[la].size() == 0) line_chain.delete(la);

    // a lookup the ports have not confirmed may still be overtaken by a recall
    if (!reqs[id].outputs_seen && !line_barrier.exists(la)) line_barrier[la] = reqs[id].entry_before;

    if (!reqs[id].shared && (reqs[id].need_ack || reqs[id].kind == K_SENDDATA)) begin
      reserved_owed[reqs[id].agent]++;
      if (reserved_owed[reqs[id].agent] > 1)
        model_error($sformatf("agent %0d owed more than one reserved credit", reqs[id].agent));
    end
    if (reqs[id].hid_valid) begin
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (reqs[id].snp_sent[agent] && snoop_req.exists(key(reqs[id].hid, agent)) &&
            snoop_req[key(reqs[id].hid, agent)] == id)
          snoop_req.delete(key(reqs[id].hid, agent));
      end
    end
    if (trace) $display("refmodel: %0t release %s", $time, req_name(id));
    finish_if_complete(id);
  endfunction

  function automatic void advance_line(la_t la);
    int id;
    while (line_head(la) >= 0) begin
      id = line_head(la);
      if (!reqs[id].active) predict(id);
      if (!release_ready(id)) break;
      release_request(id);
    end
  endfunction

  function automatic void check_release(int id);
    la_t la;
    if (!reqs.exists(id) || reqs[id].released || !reqs[id].in_line) return;
    la = reqs[id].la;
    if (line_head(la) != id || !release_ready(id)) return;
    release_request(id);
    advance_line(la);
  endfunction

  function automatic void bind_hid(int id, int hid, string what);
    if (hid >= TRACKERS) model_error($sformatf("%s of %s carries HID %0d, not a tracker", what, req_name(id), hid));
    if (!reqs[id].hid_valid) begin
      if (hid_req.exists(hid) && hid_req[hid] != id && reqs.exists(hid_req[hid]) && !reqs[hid_req[hid]].released)
        model_error($sformatf("%s of %s carries HID %0d, which %s still holds", what, req_name(id), hid,
                              req_name(hid_req[hid])));
      drain_hid_reused(hid);
      reqs[id].hid_valid = 1;
      reqs[id].hid = hid;
      hid_req[hid] = id;
      if (reqs[id].need_ack) ack_wait[key(hid, reqs[id].agent)] = id;
    end else if (reqs[id].hid != hid) begin
      model_error($sformatf("%s of %s carries HID %0d, transaction uses HID %0d", what, req_name(id), hid,
                            reqs[id].hid));
    end
  endfunction

  // recalls
  function automatic void close_recall(int rid, string reason);
    la_t la;
    int head;
    bit drained;
    la = recalls[rid].la;
    if (recalls[rid].sent != recalls[rid].acked)
      model_error($sformatf("recall HID %0d of line %010h ends (%s) with snoops to %h unanswered",
                            recalls[rid].hid, la, reason, recalls[rid].sent & ~recalls[rid].acked));
    if ((recalls[rid].data_got & recalls[rid].data_owed) != recalls[rid].data_owed)
      model_error($sformatf("recall HID %0d of line %010h ends (%s) without SnpData from %h", recalls[rid].hid,
                            la, reason, recalls[rid].data_owed & ~recalls[rid].data_got));
    if ((recalls[rid].sent & recalls[rid].minimum) != recalls[rid].minimum)
      model_error($sformatf("recall HID %0d of line %010h ends (%s) without snooping holders %h",
                            recalls[rid].hid, la, reason, recalls[rid].minimum & ~recalls[rid].sent));
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (recalls[rid].sent[agent]) begin
        snoop_recall.delete(key(recalls[rid].hid, agent));
      end
    end
    if (trace) $display("refmodel: %0t recall HID %0d of line %010h closed (%s)", $time, recalls[rid].hid, la, reason);
    drained = drain_close(rid, la);
    recall_of_line.delete(la);
    if (recall_of_hid.exists(recalls[rid].hid) && recall_of_hid[recalls[rid].hid] == rid)
      recall_of_hid.delete(recalls[rid].hid);
    recalls.delete(rid);

    // the line restarts from Invalid, or without its masked agents after a drain
    if (!drained) begin
      filter_set(la, ENTRY_INV);
      line_barrier.delete(la);
    end
    head = line_head(la);
    if (head >= 0 && reqs[head].active && !reqs[head].outputs_seen) predict(head);
    advance_line(la);
  endfunction

  // an output of the line's head transaction: any recall of the line has finished
  function automatic void head_output(la_t la);
    if (recall_of_line.exists(la)) close_recall(recall_of_line[la], "line served again");
    line_barrier.delete(la);
  endfunction

  function automatic void recall_snoop(int target, int hid, la_t la);
    int rid;
    int head;
    entry_t largest;
    entry_t smallest;
    logic [`BZ_AGENT_W+`BZ_LA_W-1:0] busy_key;

    if (hid < TRACKERS && drain_snoop(target, hid, la)) return;
    if (hid < TRACKERS || hid >= TRACKERS + RECALLS) begin
      model_error($sformatf("SnpRecall to agent %0d line %010h from HID %0d, not a recall entry (atomics and drain are not supported by the model)",
                            target, la, hid));
      return;
    end
    if (recall_of_hid.exists(hid) && recalls[recall_of_hid[hid]].la != la)
      close_recall(recall_of_hid[hid], "recall entry reused");
    if (recall_of_line.exists(la) && recalls[recall_of_line[la]].hid != hid)
      close_recall(recall_of_line[la], "line recalled again");

    if (!recall_of_line.exists(la)) begin
      head = line_head(la);
      if (head >= 0 && reqs[head].outputs_seen)
        model_error($sformatf("SnpRecall of line %010h while %s holds it", la, req_name(head)));
      smallest = (head >= 0 && reqs[head].active) ? reqs[head].entry_before : filter_get(la);
      largest  = line_barrier.exists(la) ? line_barrier[la] : smallest;
      rid = next_recall++;
      recalls[rid].la        = la;
      recalls[rid].hid       = hid;
      recalls[rid].allowed   = holders(largest);
      recalls[rid].minimum   = holders(smallest);
      recalls[rid].sent      = '0;
      recalls[rid].acked     = '0;
      recalls[rid].data_owed = '0;
      recalls[rid].data_got  = '0;
      recall_of_line[la]     = rid;
      recall_of_hid[hid]     = rid;
      if (recalls[rid].allowed == '0)
        model_error($sformatf("SnpRecall of line %010h, which the filter does not hold (%s)", la, entry_name(largest)));
      if (trace) begin
        $display("refmodel: %0t recall HID %0d of line %010h, holders %h to %h", $time, hid, la,
                 recalls[rid].minimum, recalls[rid].allowed);
      end
    end

    rid = recall_of_line[la];
    if (!recalls[rid].allowed[target])
      model_error($sformatf("SnpRecall of line %010h to agent %0d, which the filter does not name", la, target));
    if (recalls[rid].sent[target])
      model_error($sformatf("second SnpRecall of line %010h to agent %0d from HID %0d", la, target, hid));
    recalls[rid].sent[target] = 1'b1;
    snoop_recall[key(hid, target)] = rid;
    busy_key = {target[`BZ_AGENT_W-1:0], la};
    if (snoop_line_busy.exists(busy_key))
      model_error($sformatf("second snoop of line %010h outstanding toward agent %0d", la, target));
    snoop_line_busy[busy_key] = la;
  endfunction

  // outbound snoop
  function automatic void on_snoop(logic [`BZ_SNP_W-1:0] flit);
    logic [`BZ_SNPOP_W-1:0] op;
    int target;
    int hid;
    la_t la;
    int id;
    logic [`BZ_AGENT_W+`BZ_LA_W-1:0] busy_key;
    op     = flit[`BZ_SNP_OP];
    target = int'(flit[`BZ_SNP_TGT]);
    hid    = int'(flit[`BZ_SNP_HID]);
    la     = flit[`BZ_SNP_LA];
    if (trace) $display("refmodel: %0t snoop %s to %0d HID %0d line %010h", $time, snoop_name(op), target, hid, la);
    if (io_on_snoop(flit)) return;

    if (op == `BZ_SNP_RECALL) sync_cancel_snoop(la, hid, target);
    if (op == `BZ_SNP_RECALL && !(hid < TRACKERS && atomic_owns_line(la))) begin
      recall_snoop(target, hid, la);
      return;
    end
    if (op > `BZ_SNP_RECALL || op == `BZ_SNP_COPY) begin
      model_error($sformatf("%s to agent %0d line %010h is never owed here", snoop_name(op), target, la));
      stray_snoop[key(hid, target)] = 1;
      return;
    end

    head_output(la);
    id = line_head(la);
    if (id < 0 || !reqs[id].active) begin
      model_error($sformatf("%s to agent %0d HID %0d line %010h with no transaction of the line running", snoop_name(op),
                            target, hid, la));
      stray_snoop[key(hid, target)] = 1;
      return;
    end
    if (op != reqs[id].snp_op || !reqs[id].snp_owed[target] || reqs[id].snp_sent[target]) begin
      model_error($sformatf("%s to agent %0d HID %0d is not owed by %s (filter %s, %s, owed %s to %h, sent %h)",
                            snoop_name(op), target, hid, req_name(id), entry_name(reqs[id].entry_before),
                            kind_name(reqs[id].kind), snoop_name(reqs[id].snp_op), reqs[id].snp_owed,
                            reqs[id].snp_sent));
      stray_snoop[key(hid, target)] = 1;
      return;
    end
    if (op <= `BZ_SNP_FWD_ONCE &&
        (int'(flit[`BZ_SNP_FWD_TGT]) != reqs[id].agent || int'(flit[`BZ_SNP_FWD_TXN]) != reqs[id].txn)) begin
      model_error($sformatf("%s for %s carries fwd_tgt %0d fwd_txn %0d", snoop_name(op), req_name(id),
                            flit[`BZ_SNP_FWD_TGT], flit[`BZ_SNP_FWD_TXN]));
    end
    bind_hid(id, hid, snoop_name(op));
    reqs[id].outputs_seen = 1;
    reqs[id].snp_sent[target] = 1'b1;
    snoop_req[key(hid, target)] = id;
    busy_key = {target[`BZ_AGENT_W-1:0], la};
    if (snoop_line_busy.exists(busy_key))
      model_error($sformatf("second snoop of line %010h outstanding toward agent %0d", la, target));
    snoop_line_busy[busy_key] = la;
  endfunction

  // oldest open request of an agent with a txn and no response yet
  function automatic int find_open(int agent, int txn);
    foreach (agent_open[agent][index]) begin
      if (reqs[agent_open[agent][index]].txn == txn && !reqs[agent_open[agent][index]].rsp_done)
        return agent_open[agent][index];
    end
    return -1;
  endfunction

  // everything done but a final Comp, with no CompAck to follow
  function automatic bit only_comp_owed(int id);
    if (!reqs[id].active || reqs[id].rsp_done || reqs[id].need_ack) return 0;
    if (reqs[id].kind != K_COMP && reqs[id].kind != K_ERR) return 0;
    if (reqs[id].snp_acked != reqs[id].snp_owed) return 0;
    return (reqs[id].data_got & reqs[id].data_owed) == reqs[id].data_owed;
  endfunction

  // The pool entry of such a request is freed just before its Comp, so a grant may count it
  // as free. The agent still holds its own credit until the Comp arrives. A copy request of a
  // masked agent accepted before a drain's START that has shown nothing yet may still end with
  // the refusal's bare Comp, so its entry may be free as well.
  function automatic int definitely_live(int agent);
    int count;
    count = 0;
    foreach (reqs[id]) begin
      if (!reqs[id].shared || reqs[id].released || (agent >= 0 && reqs[id].agent != agent)) continue;
      if (agent < 0 && (only_comp_owed(id) || drain_may_refuse(id))) continue;
      count++;
    end
    return count;
  endfunction

  function automatic void on_grant(int agent);
    int pool_used;
    int agent_used;
    shared_unused[agent]++;
    pool_used = definitely_live(-1);
    foreach (shared_unused[index]) pool_used += shared_unused[index];
    agent_used = definitely_live(agent) + shared_unused[agent];
    if (pool_used > POOL) model_error($sformatf("shared credit granted to agent %0d with %0d of %0d pool entries held", agent, pool_used - 1, POOL));
    if (agent_used > POOL_PER_AGENT)
      model_error($sformatf("shared credit granted to agent %0d, which already holds %0d", agent, agent_used - 1));
    if (!more_flag[agent] && more_stale[agent] > GRANT_WINDOW)
      model_error($sformatf("shared credit granted to agent %0d, whose last request had more = 0", agent));
  endfunction

  // outbound response
  function automatic void on_rsp_out(logic [`BZ_RSP_W-1:0] flit);
    logic [`BZ_RSPOP_W-1:0] op;
    int node;
    int hid;
    int txn;
    int id;
    bit err;
    bit rcred;
    bit expect_rcred;
    op    = flit[`BZ_RSP_OP];
    node  = int'(flit[`BZ_RSP_NODE]);
    hid   = int'(flit[`BZ_RSP_HID]);
    txn   = int'(flit[`BZ_RSP_TXN]);
    err   = flit[`BZ_RSP_ERR];
    rcred = flit[`BZ_RSP_RCRED];
    if (trace) $display("refmodel: %0t rsp out op %0d node %0d HID %0d txn %0d err %0d rcred %0d grant %0d", $time, op,
                        node, hid, txn, err, rcred, flit[`BZ_RSP_GRANT]);

    case (op)
      `BZ_RSP_COMP, `BZ_RSP_SEND_DATA: begin
        if (op == `BZ_RSP_SEND_DATA && io_hold_send_data(flit)) return;
        io_mesh_output(hid, node, txn);
        id = find_open(node, txn);
        if (id < 0) begin
          model_error($sformatf("%s to agent %0d txn %0d with no open request", op == `BZ_RSP_COMP ? "Comp" : "SendData",
                                node, txn));
          return;
        end
        if (reqs[id].kind == K_UNSUPPORTED) return;
        if (op == `BZ_RSP_SEND_DATA) sync_cancel_swap(id, hid);
        if (!reqs[id].active) begin
          model_error($sformatf("response op %0d for %s before the requests ahead of it on the line completed", op,
                                req_name(id)));
          reqs[id].rsp_done = 1;
          return;
        end
        if (reqs[id].in_line && !reqs[id].released && line_head(reqs[id].la) == id) head_output(reqs[id].la);
        if (op == `BZ_RSP_COMP && err && drain_late_error(id)) check_release(id);
        if (!reqs[id].released) reqs[id].outputs_seen = 1;

        if (op == `BZ_RSP_SEND_DATA && reqs[id].kind == K_ATOMIC) begin
          atomic_send_data(id, node, hid, err, rcred);
          return;
        end
        if (op == `BZ_RSP_SEND_DATA) begin
          if (reqs[id].kind != K_SENDDATA) begin
            model_error($sformatf("SendData for %s, expected %s (filter %s)", req_name(id), kind_name(reqs[id].kind),
                                  entry_name(reqs[id].entry_before)));
          end
          bind_hid(id, hid, "SendData");
          wb_wait[key(hid, node)] = id;
          reqs[id].rsp_done = 1;
          if (err || rcred) model_error($sformatf("SendData for %s with err %0d rcred %0d", req_name(id), err, rcred));
          return;
        end

        if (reqs[id].kind == K_ATOMIC && atomics.exists(id) && atomics[id].sync) begin
          sync_comp_out(id, err, flit[`BZ_RSP_DEFERRED]);
        end else begin
          if (reqs[id].kind != K_COMP && reqs[id].kind != K_ERR && reqs[id].kind != K_INVCOMP) begin
            model_error($sformatf("Comp for %s, expected %s (filter %s)", req_name(id), kind_name(reqs[id].kind),
                                  entry_name(reqs[id].entry_before)));
          end
          if (err != (reqs[id].kind == K_ERR))
            model_error($sformatf("Comp for %s with err %0d", req_name(id), err));
          if (flit[`BZ_RSP_DEFERRED]) model_error($sformatf("Comp for %s with deferred = 1", req_name(id)));
        end
        if (reqs[id].kind == K_INVCOMP) begin
          bind_hid(id, hid, "Comp");
          if (reqs[id].snp_acked != reqs[id].snp_owed)
            model_error($sformatf("Comp for %s before every SnpResp (owed %h acked %h)", req_name(id),
                                  reqs[id].snp_owed, reqs[id].snp_acked));
        end
        expect_rcred = !reqs[id].shared && !reqs[id].need_ack;
        if (rcred != expect_rcred)
          model_error($sformatf("Comp for %s with rcred %0d, expected %0d", req_name(id), rcred, expect_rcred));
        if (rcred) begin
          if (reserved_held[node]) model_error($sformatf("reserved credit of agent %0d returned twice", node));
          reserved_held[node] = 1;
        end
        reqs[id].rsp_done = 1;
        check_release(id);
        finish_if_complete(id);
      end
      `BZ_RSP_CREDIT: begin
        if (!rcred && !flit[`BZ_RSP_GRANT]) model_error($sformatf("Credit to agent %0d with neither rcred nor grant", node));
        if (rcred) begin
          if (reserved_owed[node] == 0) model_error($sformatf("Credit rcred to agent %0d, which is owed none", node));
          else reserved_owed[node]--;
          if (reserved_held[node]) model_error($sformatf("reserved credit of agent %0d returned twice", node));
          reserved_held[node] = 1;
        end
        if (flit[`BZ_RSP_GRANT]) on_grant(node);
      end
      default: model_error($sformatf("response opcode %0d sent to agent %0d", op, node));
    endcase
  endfunction

  // outbound data, home to requester
  function automatic void on_dat_out(logic [`BZ_DAT_W-1:0] flit);
    int node;
    int txn;
    int hid;
    int beat;
    int id;
    logic [1:0] grant;
    node  = int'(flit[`BZ_DAT_NODE]);
    txn   = int'(flit[`BZ_DAT_TXN]);
    hid   = int'(flit[`BZ_DAT_HID]);
    beat  = int'(flit[`BZ_DAT_BEAT]);
    grant = flit[`BZ_DAT_STATE];
    if (trace) $display("refmodel: %0t CompData to %0d txn %0d HID %0d beat %0d state %0d err %0d", $time, node, txn, hid,
                        beat, grant, flit[`BZ_DAT_ERR]);
    if (flit[`BZ_DAT_OP] != `BZ_DAT_COMP_DATA) begin
      model_error($sformatf("data opcode %0d sent to agent %0d", flit[`BZ_DAT_OP], node));
      return;
    end
    if (hid == int'(`BZ_HID_SYNC)) begin
      sync_dat_out(flit);
      return;
    end

    io_mesh_output(hid, node, txn);
    id = find_open(node, txn);
    if (id < 0) begin
      model_error($sformatf("CompData to agent %0d txn %0d with no open request", node, txn));
      return;
    end
    if (reqs[id].kind == K_UNSUPPORTED) return;
    if (!reqs[id].active) begin
      model_error($sformatf("CompData for %s before the requests ahead of it on the line completed", req_name(id)));
      reqs[id].rsp_done = 1;
      return;
    end
    if (reqs[id].in_line && !reqs[id].released && line_head(reqs[id].la) == id) head_output(reqs[id].la);
    if (!reqs[id].released) reqs[id].outputs_seen = 1;
    if (reqs[id].kind == K_ATOMIC) begin
      atomic_dat_out(id, flit);
      return;
    end
    if (flit[`BZ_DAT_LAST] != flit[`BZ_DAT_BEAT])
      model_error($sformatf("CompData to agent %0d beat %0d with last %0d", node, beat, flit[`BZ_DAT_LAST]));

    if (reqs[id].rsp_beats == 2'b00) begin
      if (!(reqs[id].kind == K_MEMRD || reqs[id].kind == K_INVRD || (reqs[id].kind == K_FWD && reqs[id].rd_owed)))
        model_error($sformatf("CompData from the home for %s, expected %s (filter %s)", req_name(id),
                              kind_name(reqs[id].kind), entry_name(reqs[id].entry_before)));
      if (reqs[id].snp_acked != reqs[id].snp_owed)
        model_error($sformatf("CompData for %s before every SnpResp (owed %h acked %h)", req_name(id),
                              reqs[id].snp_owed, reqs[id].snp_acked));
      if (!reqs[id].rd_seen) model_error($sformatf("CompData for %s without a memory read", req_name(id)));
      if ((reqs[id].data_got & reqs[id].data_owed) != reqs[id].data_owed)
        model_error($sformatf("CompData for %s before every announced SnpData line (owed %h got %h)", req_name(id),
                              reqs[id].data_owed, reqs[id].data_got));
    end
    if (grant != reqs[id].grant)
      model_error($sformatf("CompData for %s with state %0d, expected %0d (filter %s)", req_name(id), grant,
                            reqs[id].grant, entry_name(reqs[id].entry_before)));
    if (reqs[id].rsp_beats[beat]) model_error($sformatf("CompData beat %0d for %s sent twice", beat, req_name(id)));
    bind_hid(id, hid, "CompData");
    reqs[id].rsp_beats[beat] = 1'b1;
    reqs[id].rsp_err[beat] = flit[`BZ_DAT_ERR];
    if (reqs[id].rsp_beats == 2'b11) begin
      // a failed beat marks itself and every later beat
      if (reqs[id].rsp_err != {reqs[id].rd_err[1] | reqs[id].rd_err[0], reqs[id].rd_err[0]})
        model_error($sformatf("CompData for %s has err %b by beat, memory read responses %b", req_name(id),
                              reqs[id].rsp_err, reqs[id].rd_err));
      reqs[id].rsp_done = 1;
    end
  endfunction

  // owner to requester data seen in the mesh
  function automatic void on_forward(logic [`BZ_DAT_W-1:0] flit);
    int hid;
    int id;
    int beat;
    logic [1:0] grant;
    hid   = int'(flit[`BZ_DAT_HID]);
    beat  = int'(flit[`BZ_DAT_BEAT]);
    grant = flit[`BZ_DAT_STATE];
    if (trace) $display("refmodel: %0t forwarded CompData to %0d HID %0d beat %0d state %0d", $time, flit[`BZ_DAT_NODE], hid,
                        beat, grant);
    if (!hid_req.exists(hid) || !reqs.exists(hid_req[hid]) || reqs[hid_req[hid]].kind != K_FWD) begin
      model_error($sformatf("forwarded CompData to agent %0d with HID %0d, no forward running", flit[`BZ_DAT_NODE], hid));
      return;
    end
    id = hid_req[hid];
    if (int'(flit[`BZ_DAT_NODE]) != reqs[id].agent || int'(flit[`BZ_DAT_TXN]) != reqs[id].txn)
      model_error($sformatf("forwarded CompData for %s goes to agent %0d txn %0d", req_name(id), flit[`BZ_DAT_NODE],
                            flit[`BZ_DAT_TXN]));
    case (reqs[id].snp_op)
      `BZ_SNP_FWD_SHARED: if (grant != `BZ_GRANT_S) model_error($sformatf("forwarded CompData for %s in state %0d", req_name(id), grant));
      `BZ_SNP_FWD_UNIQUE:
      if (grant != `BZ_GRANT_E && grant != `BZ_GRANT_M) model_error($sformatf("forwarded CompData for %s in state %0d", req_name(id), grant));
      default: if (grant != `BZ_GRANT_COPY) model_error($sformatf("forwarded CompData for %s in state %0d", req_name(id), grant));
    endcase
    if (reqs[id].fwd_beats[beat] || (reqs[id].fwd_resp && !reqs[id].fwded))
      model_error($sformatf("unexpected forwarded CompData beat %0d for %s", beat, req_name(id)));
    reqs[id].fwd_beats[beat] = 1'b1;
    if (reqs[id].fwd_beats == 2'b11) reqs[id].rsp_done = 1;
    finish_if_complete(id);
  endfunction

  // requests
  function automatic void on_request(logic [`BZ_REQ_W-1:0] flit);
    int id;
    int agent;
    logic [`BZ_OP_W-1:0] op;
    la_t la;
    agent = int'(flit[`BZ_REQ_SRC]);
    op    = flit[`BZ_REQ_OP];
    la    = flit[`BZ_REQ_LA];
    if (trace) $display("refmodel: %0t request %s agent %0d txn %0d line %010h shared %0d more %0d", $time, op_name(op),
                        agent, flit[`BZ_REQ_TXN], la, flit[`BZ_REQ_SHARED], flit[`BZ_REQ_MORE]);

    // a request without a credit is dropped by the home
    if (flit[`BZ_REQ_SHARED]) begin
      if (shared_unused[agent] == 0) begin
        stray($sformatf("agent %0d sent %s on a shared credit it does not hold", agent, op_name(op)));
        return;
      end
      shared_unused[agent]--;
    end else begin
      if (!reserved_held[agent]) begin
        stray($sformatf("agent %0d sent %s on its reserved credit while that is in use", agent, op_name(op)));
        return;
      end
      reserved_held[agent] = 0;
    end
    more_flag[agent]  = flit[`BZ_REQ_MORE];
    more_stale[agent] = 0;
    more_cycle[agent] = cycle;

    id = int'(next_seq++);
    reqs[id] = '{default: '0};
    reqs[id].seq          = next_seq - 1;
    reqs[id].accepted     = cycle;
    reqs[id].agent        = agent;
    reqs[id].txn          = int'(flit[`BZ_REQ_TXN]);
    reqs[id].op           = op;
    reqs[id].la           = la;
    reqs[id].shared       = flit[`BZ_REQ_SHARED];
    reqs[id].in_line      = 0;
    reqs[id].active       = 0;
    reqs[id].released     = 0;
    reqs[id].outputs_seen = 0;
    reqs[id].hid_valid    = 0;
    reqs[id].hid          = -1;
    reqs[id].rsp_done     = 0;
    reqs[id].need_ack     = 0;
    reqs[id].kind         = K_ERR;
    reqs[id].snp_owed     = '0;
    reqs[id].snp_acked    = '0;
    agent_open[agent].push_back(id);
    drain_classify(id);

    if (op == `BZ_OP_ATOMIC) atomic_request(id, flit);
    if (op == `BZ_OP_SYNC) sync_request(id, flit);
    if ((op > `BZ_OP_MESH_MAX && op != `BZ_OP_SYNC) || slice_of(la) != slice ||
        (op == `BZ_OP_ATOMIC && atomic_refused(flit)) || (op == `BZ_OP_SYNC && sync_refused(flit))) begin
      reqs[id].active = 1;
      reqs[id].released = 1;
      return;
    end

    reqs[id].in_line = 1;
    line_chain[la].push_back(id);
    if (line_head(la) == id) advance_line(la);
  endfunction

  function automatic void snoop_done(la_t la, int node);
    snoop_line_busy.delete({node[`BZ_AGENT_W-1:0], la});
  endfunction

  // inbound responses
  function automatic void on_rsp_in(logic [`BZ_RSP_W-1:0] flit);
    logic [`BZ_RSPOP_W-1:0] op;
    int node;
    int hid;
    int k;
    int id;
    int rid;
    int count;
    op   = flit[`BZ_RSP_OP];
    node = int'(flit[`BZ_RSP_NODE]);
    hid  = int'(flit[`BZ_RSP_HID]);
    k    = key(hid, node);
    if (trace) $display("refmodel: %0t rsp in op %0d node %0d HID %0d kept %0d data_home %0d fwded %0d wbb %0d count %0d", $time,
                        op, node, hid, flit[`BZ_RSP_KEPT], flit[`BZ_RSP_DATA_HOME], flit[`BZ_RSP_FWDED],
                        flit[`BZ_RSP_WBB], flit[`BZ_RSP_COUNT]);

    case (op)
      `BZ_RSP_SNP_RESP: begin
        if (io_on_rsp_in(flit)) return;
        if (stray_snoop.exists(k)) begin
          stray_snoop.delete(k);
          return;
        end
        if (snoop_recall.exists(k)) begin
          rid = snoop_recall[k];
          if (recalls[rid].acked[node]) model_error($sformatf("second SnpResp from agent %0d to recall HID %0d", node, hid));
          recalls[rid].acked[node] = 1'b1;
          if (flit[`BZ_RSP_DATA_HOME]) recalls[rid].data_owed[node] = 1'b1;
          if (flit[`BZ_RSP_KEPT]) model_error($sformatf("agent %0d keeps line %010h after SnpRecall", node, recalls[rid].la));
          snoop_done(recalls[rid].la, node);
          return;
        end
        if (!snoop_req.exists(k) || !reqs.exists(snoop_req[k])) begin
          stray($sformatf("SnpResp from agent %0d with HID %0d, no snoop outstanding", node, hid));
          return;
        end
        id = snoop_req[k];
        if (reqs[id].snp_acked[node]) begin
          stray($sformatf("second SnpResp from agent %0d for %s", node, req_name(id)));
          return;
        end
        reqs[id].snp_acked[node] = 1'b1;
        if (flit[`BZ_RSP_DATA_HOME]) reqs[id].data_owed[node] = 1'b1;
        else if (reqs[id].data_got[node])
          model_error($sformatf("agent %0d answers %s with data_home = 0 after sending SnpData", node, req_name(id)));
        snoop_done(reqs[id].la, node);
        if (reqs[id].kind == K_FWD && node == reqs[id].owner) begin
          reqs[id].fwd_resp = 1;
          reqs[id].fwded    = flit[`BZ_RSP_FWDED];
          reqs[id].wbb      = flit[`BZ_RSP_WBB];
          if (!reqs[id].fwded) begin
            reqs[id].rd_owed = 1;
            if (reqs[id].fwd_beats != 2'b00)
              model_error($sformatf("owner %0d answers fwded = 0 for %s after forwarding data", node, req_name(id)));
          end

          // an answer from the write-back buffer removes the owner where precise
          if (reqs[id].wbb && reqs[id].snp_op != `BZ_SNP_FWD_UNIQUE) begin
            reqs[id].entry_after = remove_agent(reqs[id].entry_after, node);
            if (reqs[id].snp_op == `BZ_SNP_FWD_ONCE) reqs[id].entry_after = ENTRY_INV;
            filter_set(reqs[id].la, reqs[id].entry_after);
          end
        end else if (reqs[id].kind != K_FWD && flit[`BZ_RSP_FWDED]) begin
          model_error($sformatf("agent %0d answers %s with fwded = 1", node, snoop_name(reqs[id].snp_op)));
        end
        if (reqs[id].kind == K_ATOMIC) atomic_snoop_resp(id, node, flit);
        check_release(id);
      end
      `BZ_RSP_COMP_ACK: begin
        if (!ack_wait.exists(k) || !reqs.exists(ack_wait[k])) begin
          stray($sformatf("CompAck from agent %0d with HID %0d, none owed", node, hid));
          return;
        end
        id = ack_wait[k];
        ack_wait.delete(k);
        if (!reqs[id].rsp_done)
          model_error($sformatf("CompAck for %s before its data or Comp", req_name(id)));
        reqs[id].ack_seen = 1;
        check_release(id);
      end
      `BZ_RSP_CREDIT_RET: begin
        count = int'(flit[`BZ_RSP_COUNT]);
        if (count < 1 || count > POOL_PER_AGENT) model_error($sformatf("CreditReturn from agent %0d with count %0d", node, count));
        if (count > shared_unused[node]) begin
          stray($sformatf("CreditReturn of %0d from agent %0d, which holds %0d unused", count, node, shared_unused[node]));
          count = shared_unused[node];
        end
        shared_unused[node] -= count;

        // the home may take a request and a later CreditReturn in one cycle, and then the request's more decides
        if (!more_flag[node] || cycle - more_cycle[node] > longint'(TAKE_SKEW)) more_flag[node] = 0;
        more_stale[node] = 0;
      end
      default: stray($sformatf("response opcode %0d from agent %0d", op, node));
    endcase
  endfunction

  function automatic void expect_write(la_t la, logic [511:0] data, int hid);
    write_expect[la].push_back(data);
    write_expect_hid[la].push_back(hid);
  endfunction

  // inbound data
  function automatic void on_dat_in(logic [`BZ_DAT_W-1:0] flit);
    logic [`BZ_DATOP_W-1:0] op;
    int node;
    int hid;
    int beat;
    int k;
    int id;
    int rid;
    la_t la;
    op   = flit[`BZ_DAT_OP];
    node = int'(flit[`BZ_DAT_NODE]);
    hid  = int'(flit[`BZ_DAT_HID]);
    beat = int'(flit[`BZ_DAT_BEAT]);
    k    = key(hid, node);
    if (trace) $display("refmodel: %0t data in op %0d node %0d HID %0d beat %0d", $time, op, node, hid, beat);
    if (io_on_dat_in(flit)) return;

    if (op == `BZ_DAT_SNP_DATA) begin
      if (snoop_req.exists(k) && !reqs.exists(snoop_req[k])) snoop_req.delete(k);
      if (!snoop_req.exists(k) && !snoop_recall.exists(k)) begin
        stray($sformatf("SnpData from agent %0d with HID %0d, no snoop outstanding", node, hid));
        return;
      end
    end else if (op == `BZ_DAT_WB_DATA) begin
      if (!wb_wait.exists(k)) begin
        stray($sformatf("WbData from agent %0d with HID %0d, no SendData outstanding", node, hid));
        return;
      end
    end else begin
      atomic_data_in(flit);
      return;
    end

    if (flit[`BZ_DAT_LAST] != flit[`BZ_DAT_BEAT])
      model_error($sformatf("data from agent %0d beat %0d with last %0d", node, beat, flit[`BZ_DAT_LAST]));
    if (!beat_mask.exists(k)) begin
      beat_mask[k] = 2'b00;
      beat_data[k] = '0;
    end
    if (beat_mask[k][beat]) model_error($sformatf("data beat %0d from agent %0d HID %0d twice", beat, node, hid));
    beat_mask[k][beat] = 1'b1;
    beat_data[k][256*beat+:256] = flit[`BZ_DAT_DATA];
    if (beat_mask[k] != 2'b11) return;

    if (op == `BZ_DAT_WB_DATA) begin
      id = wb_wait[k];
      wb_wait.delete(k);
      expect_write(reqs[id].la, beat_data[k], hid);
      reqs[id].wb_done = 1;
      beat_mask.delete(k);
      beat_data.delete(k);
      check_release(id);
      return;
    end

    if (snoop_recall.exists(k)) begin
      rid = snoop_recall[k];
      la = recalls[rid].la;
      if (recalls[rid].acked[node] && !recalls[rid].data_owed[node])
        model_error($sformatf("SnpData from agent %0d for recall HID %0d after SnpResp data_home = 0", node, hid));
      recalls[rid].data_got[node] = 1'b1;
      expect_write(la, beat_data[k], hid);
    end else begin
      id = snoop_req[k];
      la = reqs[id].la;
      if (reqs[id].snp_acked[node] && !reqs[id].data_owed[node])
        model_error($sformatf("SnpData from agent %0d for %s after SnpResp data_home = 0", node, req_name(id)));
      reqs[id].data_got[node] = 1'b1;
      if (reqs[id].kind == K_ATOMIC) atomic_dirty(id, node, beat_data[k]);
      else expect_write(la, beat_data[k], hid);
    end
    beat_mask.delete(k);
    beat_data.delete(k);
    if (!snoop_recall.exists(k)) check_release(snoop_req[k]);
  endfunction

  // memory port
  function automatic void on_axi_read(int id_axi, la_t la);
    int id;
    if (trace) $display("refmodel: %0t AXI read ID %0d line %010h", $time, id_axi, la);
    if (io_on_axi_read(id_axi, la)) return;
    sync_cancel_read(la, id_axi);
    head_output(la);
    id = line_head(la);

    // A cancel without effect shows no output but its memory read, which went to the waiting request.
    // A second read of the line after the first has returned, under that request's HID or under
    // another tracker's, shows that the first was the cancel's, because the request reads memory once
    // and the line runs one transaction at a time.
    if (id >= 0 && reqs[id].active && reqs[id].rd_seen && reqs[id].hid_valid && !read_of_id.exists(reqs[id].hid) &&
        sync_cancel_unswap(la, sync_cancel_candidate(la, 0), reqs[id].hid))
      id = line_head(la);
    if (id < 0 || !reqs[id].active || !reqs[id].rd_owed || reqs[id].rd_seen) begin
      if (id >= 0 && reqs[id].active)
        model_error($sformatf("memory read ID %0d of line %010h not owed by %s (%s, filter %s)", id_axi, la, req_name(id),
                              kind_name(reqs[id].kind), entry_name(reqs[id].entry_before)));
      else model_error($sformatf("memory read ID %0d of line %010h with no transaction of the line running", id_axi, la));
      return;
    end
    bind_hid(id, id_axi, "memory read");
    reqs[id].outputs_seen = 1;
    reqs[id].rd_seen = 1;
    read_of_id[id_axi] = id;
    read_beat[id_axi] = 0;
    if (reqs[id].kind == K_ATOMIC) atomic_read(id, la);
  endfunction

  function automatic void on_axi_rdata(int id_axi, logic [1:0] resp, bit last);
    int id;
    if (io_on_axi_rdata(id_axi, resp, last)) return;
    if (!read_of_id.exists(id_axi)) return;
    id = read_of_id[id_axi];
    if (reqs.exists(id) && read_beat[id_axi] < 2 && resp != `BZ_AXI_RESP_OKAY) reqs[id].rd_err[read_beat[id_axi]] = 1'b1;
    read_beat[id_axi]++;
    if (last) begin
      read_of_id.delete(id_axi);
      read_beat.delete(id_axi);
      if (reqs.exists(id) && reqs[id].kind == K_ATOMIC) atomic_read_done(id);
    end
  endfunction

  function automatic void check_write(la_t la, int id_axi, logic [511:0] data, bit full);
    int match;
    bz_tb_sb_pkg::sb_mem_write(la, data);
    void'(sync_pending_write(la, data));
    if (trace) $display("refmodel: %0t AXI write ID %0d line %010h", $time, id_axi, la);
    if (!full) model_error($sformatf("memory write ID %0d of line %010h without full strobes", id_axi, la));
    match = -1;
    if (write_expect.exists(la)) begin
      foreach (write_expect[la][index]) begin
        if (match < 0 && write_expect[la][index] === data) match = index;
      end
    end
    if (match < 0 && sync_cancel_unswap(la, -1, id_axi) && write_expect.exists(la)) begin
      foreach (write_expect[la][index]) if (match < 0 && write_expect[la][index] === data) match = index;
    end
    if (match < 0 && sync_optional_write(la, data)) return;
    if (match < 0) begin
      model_error($sformatf("memory write ID %0d of line %010h carries data %h that no WbData, SnpData or atomic brought",
                            id_axi, la, data));
      return;
    end
    if (match != 0) model_error($sformatf("memory writes of line %010h out of order", la));
    if (write_expect_hid[la][match] != id_axi)
      model_error($sformatf("memory write of line %010h uses ID %0d, data came to HID %0d", la, id_axi,
                            write_expect_hid[la][match]));
    write_expect[la].delete(match);
    write_expect_hid[la].delete(match);
    if (write_expect[la].size() == 0) begin
      write_expect.delete(la);
      write_expect_hid.delete(la);
    end
  endfunction

  function automatic void pair_writes();
    while (write_addr_q.size() > 0 && write_data_q.size() > 0) begin
      la_t la;
      int id_axi;
      logic [511:0] data;
      bit full;
      logic [63:0] strb;
      la     = write_addr_q.pop_front();
      id_axi = write_id_q.pop_front();
      data   = write_data_q.pop_front();
      full   = write_full_q.pop_front();
      strb   = write_strb_q.pop_front();
      if (!io_check_write(la, id_axi, data, strb)) check_write(la, id_axi, data, full);
    end
  endfunction

  function automatic void reset_model();
    reqs.delete();
    foreach (agent_open[agent]) agent_open[agent].delete();
    line_chain.delete();
    filter.delete();
    line_barrier.delete();
    recalls.delete();
    recall_of_line.delete();
    recall_of_hid.delete();
    snoop_req.delete();
    snoop_recall.delete();
    stray_snoop.delete();
    ack_wait.delete();
    wb_wait.delete();
    hid_req.delete();
    beat_data.delete();
    beat_mask.delete();
    snoop_line_busy.delete();
    read_of_id.delete();
    read_beat.delete();
    write_addr_q.delete();
    write_id_q.delete();
    write_data_q.delete();
    write_full_q.delete();
    write_expect.delete();
    write_expect_hid.delete();
    atomic_reset();
    sync_reset();
    write_beat_cur = 0;
    write_cur = '0;
    write_strb_cur = '0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      reserved_held[agent] = 1;
      reserved_owed[agent] = 0;
      shared_unused[agent] = 0;
      more_flag[agent] = 0;
      more_stale[agent] = 0;
      more_cycle[agent] = 0;
    end
    rsp_link_credits = 0;
    cycle = 0;
    io_reset();
    drain_reset();
  endfunction

  // every line an agent holds is named by the filter, by the lookup state of the
  // line's running transaction or by a recall still in progress
  function automatic void check_covered(int agent, la_t la);
    agents_t covered;
    int head;
    covered = holders(filter_get(la));
    head = line_head(la);
    if (head >= 0 && reqs[head].active) covered |= holders(reqs[head].entry_before);
    if (line_barrier.exists(la)) covered |= holders(line_barrier[la]);
    if (recall_of_line.exists(la)) covered |= recalls[recall_of_line[la]].allowed;
    if (!covered[agent])
      model_error($sformatf("agent %0d holds line %010h, which the filter does not cover (%s)", agent, la,
                            entry_name(filter_get(la))));
  endfunction

  // gains of this edge wait for the next one, whatever order the processes ran in
  function automatic void check_gains(bit all = 0);
    while (bz_tb_sb_pkg::sb_gains.size() > 0 && (all || bz_tb_sb_pkg::sb_gains[0].seen < $time)) begin
      bz_tb_sb_pkg::sb_gain_t gain;
      gain = bz_tb_sb_pkg::sb_gains.pop_front();
      check_covered(int'(gain.agent), gain.la);
    end
  endfunction

  // end-of-test checks, called by the testbench once traffic has drained
  function automatic void check_quiescent();
    int outstanding;
    int recall_ids[$];
    io_quiescent();
    sync_quiescent();
    foreach (recalls[rid]) recall_ids.push_back(rid);
    foreach (recall_ids[index]) close_recall(recall_ids[index], "end of test");

    outstanding = 0;
    foreach (reqs[id]) begin
      outstanding++;
      if (outstanding <= 20) begin
        model_error($sformatf("%s accepted at cycle %0d never completed: %s%s, snoops owed %h sent %h acked %h, read %0d/%0d, response %0d, CompAck %0d",
                              req_name(id), reqs[id].accepted, "",
                              reqs[id].active ? kind_name(reqs[id].kind) : "waiting for older requests of the line", reqs[id].snp_owed, reqs[id].snp_sent, reqs[id].snp_acked,
                              reqs[id].rd_owed, reqs[id].rd_seen, reqs[id].rsp_done, reqs[id].ack_seen));
      end
    end
    if (outstanding > 20) model_error($sformatf("%0d requests never completed in all", outstanding));
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (reserved_owed[agent] != 0) model_error($sformatf("reserved credit of agent %0d never returned", agent));
    end
    foreach (write_expect[la]) begin
      model_error($sformatf("%0d dirty line(s) of line %010h never written to memory", write_expect[la].size(), la));
    end
    if (write_addr_q.size() != 0 || write_data_q.size() != 0 || write_beat_cur != 0)
      model_error($sformatf("memory writes left unpaired: %0d addresses, %0d data bursts, %0d beats",
                            write_addr_q.size(), write_data_q.size(), write_beat_cur));
    check_gains(1);
    foreach (bz_tb_sb_pkg::sb_line_state[la]) begin
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (bz_tb_sb_pkg::sb_line_state[la][2*agent+:2] != 2'(bz_tb_sb_pkg::SB_ST_I)) check_covered(agent, la);
      end
    end
    foreach (stray_snoop[k]) model_error($sformatf("snoop to agent %0d HID %0d never answered", k % AGENTS, k / AGENTS));
    $display("refmodel: quiescence check at %0t, %0d requests still open", $time, outstanding);
  endfunction

  // predicted filter state of a line, for tests
  function automatic int predicted_state(la_t la);
    return int'(entry_state(filter_get(la)));
  endfunction

  function automatic agents_t predicted_holders(la_t la);
    return holders(filter_get(la));
  endfunction

  logic [`BZ_SLICE_W-1:0] slice;

  function new();
    trace = $test$plusargs("bz_ref_trace");
    stray_ok = $test$plusargs("bz_ref_stray_ok");
    next_seq = 0;
    next_recall = 0;
    slice = '0;
    bz_tb_sb_pkg::sb_track_gains = 1;
    reset_model();
  endfunction

  function automatic void on_axi_write_address(la_t la, int id_axi);
    write_addr_q.push_back(la);
    write_id_q.push_back(id_axi);
  endfunction

  function automatic void on_axi_write_beat(logic [`BZ_DATA_W-1:0] data, logic [`BZ_STRB_W-1:0] strobes, bit last);
    if (write_beat_cur < 2) begin
      write_cur[256*write_beat_cur+:256] = data;
      write_strb_cur[32*write_beat_cur+:32] = strobes;
    end
    write_beat_cur++;
    if (last) begin
      write_data_q.push_back(write_cur);
      write_full_q.push_back(write_beat_cur == 2 && write_strb_cur == '1);
      write_strb_q.push_back(write_strb_cur);
      write_beat_cur = 0;
      write_cur = '0;
      write_strb_cur = '0;
    end
  endfunction

`include "bz_tb_ref_drain.svh"

  // staleness of the more flag counts only cycles the home could send a response
  function automatic void on_cycle_end(logic rsp_credit, logic rsp_valid);
    rsp_link_credits = rsp_link_credits + int'(rsp_credit) - int'(rsp_valid);
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (!more_flag[agent] && rsp_link_credits > 0 && more_stale[agent] <= GRANT_WINDOW) more_stale[agent]++;
    end
  endfunction

  `include "bz_tb_ref_io.svh"
endclass
/* verilator lint_on DECLFILENAME */

module bz_tb_refmodel (
    input logic clk,
    input logic rst_n,
    input logic [`BZ_SLICE_W-1:0] slice_id,

    input logic                 s_req_valid,
    input logic [`BZ_REQ_W-1:0] s_req_flit,
    input logic                 s_req_credit,
    input logic                 s_rsp_valid,
    input logic [`BZ_RSP_W-1:0] s_rsp_flit,
    input logic                 s_rsp_credit,
    input logic                 s_dat_valid,
    input logic [`BZ_DAT_W-1:0] s_dat_flit,
    input logic                 s_dat_credit,
    input logic                 m_snp_valid,
    input logic [`BZ_SNP_W-1:0] m_snp_flit,
    input logic                 m_snp_credit,
    input logic                 m_rsp_valid,
    input logic [`BZ_RSP_W-1:0] m_rsp_flit,
    input logic                 m_rsp_credit,
    input logic                 m_dat_valid,
    input logic [`BZ_DAT_W-1:0] m_dat_flit,
    input logic                 m_dat_credit,

    input logic [ `BZ_HID_W-1:0] m_axi_awid,
    input logic [  `BZ_PA_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [`BZ_DATA_W-1:0] m_axi_wdata,
    input logic [`BZ_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [ `BZ_HID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [ `BZ_HID_W-1:0] m_axi_arid,
    input logic [  `BZ_PA_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [ `BZ_HID_W-1:0] m_axi_rid,
    input logic [`BZ_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    input logic                 fwd_valid,
    input logic [`BZ_DAT_W-1:0] fwd_flit,

    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`BZ_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [              31:0] s_apb_pwdata,
    input logic [              31:0] s_apb_prdata,
    input logic                      s_apb_pready
);

  bz_tb_ref_model model;
  bit rst_seen;

  function automatic void check_quiescent();
    model.check_quiescent();
  endfunction

  // predicted filter state of a line, for tests
  function automatic int predicted_state(logic [`BZ_LA_W-1:0] la);
    return model.predicted_state(la);
  endfunction

  function automatic logic [`BZ_AGENTS-1:0] predicted_holders(logic [`BZ_LA_W-1:0] la);
    return model.predicted_holders(la);
  endfunction

  function automatic int predicted_lines();
    return model.filter.size();
  endfunction

  // deferred reads and lists, for the checker, the cover points and tests
  function automatic bit sync_waiting(int agent, int txn);
    return model.sync_waiting(agent, txn);
  endfunction

  function automatic int sync_errors(int cause);
    return model.sync_errors.exists(cause) ? model.sync_errors[cause] : 0;
  endfunction

  // longest walk, takes in mid-list, longest list and most lists in one line
  function automatic int sync_figure(int which);
    case (which)
      0: return model.sync_walk_max;
      1: return model.sync_take_mid;
      2: return model.sync_list_max;
      default: return model.sync_lists_in_line_max;
    endcase
  endfunction

  function automatic int predicted_named_lines(logic [`BZ_AGENTS-1:0] agents);
    return model.drain_named_lines(agents);
  endfunction

  initial begin
    rst_seen = 0;
    model = new();
  end

  // Within a cycle, read data is taken first because the home may pass an R beat
  // to its data egress in the same cycle, then home outputs, then the mesh inputs
  // that can only have effects from the next cycle on.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_seen) bz_tb_sb_pkg::sb_reset();
      rst_seen = 1;
      bz_tb_sb_pkg::sb_sync_model = 0;
      model.reset_model();
    end else begin
      rst_seen = 0;
      bz_tb_sb_pkg::sb_sync_model = 1;
      model.slice = slice_id;
      model.cycle++;

      // agents' fills of earlier cycles, checked against the model as it stood then
      model.check_gains();
      model.io_take();
      model.io_check_reads();

      if (s_req_credit) model.drain_init_done = 1;
      if (s_apb_psel && s_apb_penable && s_apb_pready)
        model.on_apb(s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_prdata);

      if (m_axi_rvalid && m_axi_rready) model.on_axi_rdata(int'(m_axi_rid), m_axi_rresp, m_axi_rlast);
      if (m_axi_arvalid && m_axi_arready) model.on_axi_read(int'(m_axi_arid), m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W]);
      if (m_axi_awvalid && m_axi_awready) model.on_axi_write_address(m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W], int'(m_axi_awid));
      if (m_axi_wvalid && m_axi_wready) model.on_axi_write_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
      model.pair_writes();

      if (m_snp_valid) model.on_snoop(m_snp_flit);
      if (m_rsp_valid) model.on_rsp_out(m_rsp_flit);
      if (m_dat_valid) model.on_dat_out(m_dat_flit);
      if (fwd_valid) model.on_forward(fwd_flit);
      if (s_req_valid) model.on_request(s_req_flit);
      if (s_rsp_valid) model.on_rsp_in(s_rsp_flit);
      if (s_dat_valid) model.on_dat_in(s_dat_flit);
      model.on_cycle_end(m_rsp_credit, m_rsp_valid);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
