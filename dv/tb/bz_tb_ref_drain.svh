  // drain control as software programmed it
  localparam int DRAIN_IDLE = 0;
  localparam int DRAIN_ACTIVE = 1;
  localparam int DRAIN_STOPPING = 2;

  // copy requests of masked agents
  localparam int DRAIN_MUST_ERR = 1;
  localparam int DRAIN_MAY_ERR = 2;

  bit          drain_init_done;
  logic [`BZ_GROUPS-1:0] drain_mask_reg;
  int          drain_state;
  agents_t     drain_agents;
  longint      drain_start_cycle;
  bit          drain_done_seen;
  int          drain_starts;
  int          drain_class[int];
  bit          drain_rids[int];

  function automatic void drain_reset();
    drain_init_done   = 0;
    drain_mask_reg    = '0;
    drain_state       = DRAIN_IDLE;
    drain_agents      = '0;
    drain_start_cycle = 0;
    drain_done_seen   = 0;
    drain_class.delete();
    drain_rids.delete();
  endfunction

  function automatic agents_t agents_of_groups(logic [`BZ_GROUPS-1:0] groups);
    agents_t set;
    set = '0;
    for (int group = 0; group < `BZ_GROUPS; group++) if (groups[group]) set[4*group+:4] = 4'hf;
    return set;
  endfunction

  function automatic bit drain_copy_op(logic [`BZ_OP_W-1:0] op);
    return op == `BZ_OP_RD_SHARED || op == `BZ_OP_RD_UNIQUE || op == `BZ_OP_UPGRADE;
  endfunction

  // the entry left by a drain lookup
  function automatic entry_t drain_strip(entry_t entry);
    logic [`BZ_GROUPS-1:0] groups;
    entry_t result;
    case (entry_state(entry))
      `BZ_ST_UNIQUE: if (drain_agents[entry_ptr0(entry)]) return ENTRY_INV;
      `BZ_ST_PTR: begin
        result = entry;
        if (entry_ptr1_valid(entry) && drain_agents[entry_ptr1(entry)]) result = make_ptr(entry_ptr0(entry), 0, 0);
        if (drain_agents[entry_ptr0(result)]) begin
          if (!entry_ptr1_valid(result)) return ENTRY_INV;
          return make_ptr(entry_ptr1(result), 0, 0);
        end
        return result;
      end
      `BZ_ST_COARSE: begin
        groups = entry[`BZ_SHARERS_VEC];
        for (int group = 0; group < `BZ_GROUPS; group++) if (drain_agents[4*group]) groups[group] = 1'b0;
        if (groups == '0) return ENTRY_INV;
        return make_coarse(groups);
      end
      default: ;
    endcase
    return entry;
  endfunction

  // request acceptance
  function automatic void drain_classify(int id);
    if (!drain_copy_op(reqs[id].op) || !drain_agents[reqs[id].agent]) return;
    if (drain_state == DRAIN_ACTIVE && cycle > drain_start_cycle) drain_class[id] = DRAIN_MUST_ERR;
    else if (drain_state != DRAIN_IDLE) drain_class[id] = DRAIN_MAY_ERR;
  endfunction

  // a copy request accepted before START with no output yet, which the drain may still refuse
  function automatic bit drain_may_refuse(int id);
    return drain_class.exists(id) && drain_class[id] == DRAIN_MAY_ERR && reqs[id].active && !reqs[id].rsp_done &&
           !reqs[id].outputs_seen && reqs[id].kind != K_ERR;
  endfunction

  function automatic bit drain_refused(int id);
    return drain_class.exists(id) && drain_class[id] == DRAIN_MUST_ERR;
  endfunction

  // An error Comp for a copy request accepted before START: its lookup came after START, so it
  // had no effect.
  function automatic bit drain_late_error(int id);
    if (!drain_class.exists(id) || drain_class[id] != DRAIN_MAY_ERR || reqs[id].kind == K_ERR) return 0;
    if (reqs[id].outputs_seen) return 0;
    if (trace) $display("refmodel: %0t %s refused by the drain after its lookup was predicted", $time, req_name(id));
    reqs[id].kind        = K_ERR;
    reqs[id].need_ack    = 0;
    reqs[id].snp_op      = SNP_NONE;
    reqs[id].snp_owed    = '0;
    reqs[id].owner       = -1;
    reqs[id].rd_owed     = 0;
    reqs[id].entry_after = reqs[id].entry_before;
    if (line_head(reqs[id].la) == id) filter_set(reqs[id].la, reqs[id].entry_before);
    if (reqs[id].hid_valid) ack_wait.delete(key(reqs[id].hid, reqs[id].agent));
    return 1;
  endfunction

  // SnpRecall from a tracker: a drain request of the line
  function automatic bit drain_snoop(int target, int hid, la_t la);
    int rid;
    int head;
    entry_t largest;
    entry_t smallest;
    logic [`BZ_AGENT_W+`BZ_LA_W-1:0] busy_key;

    if (drain_state == DRAIN_IDLE && drain_rids.size() == 0) return 0;
    // An atomic with no output yet may be behind a drain request or be the sender, and the
    // model takes it as the sender.
    head = line_head(la);
    if (head >= 0 && reqs[head].active && reqs[head].kind == K_ATOMIC &&
        (!reqs[head].hid_valid || reqs[head].hid == hid))
      return 0;

    if (recall_of_hid.exists(hid) && recalls[recall_of_hid[hid]].la != la)
      close_recall(recall_of_hid[hid], "tracker reused");
    if (recall_of_line.exists(la) && recalls[recall_of_line[la]].hid != hid)
      close_recall(recall_of_line[la], "line drained");

    if (!recall_of_line.exists(la)) begin
      head = line_head(la);
      if (head >= 0 && reqs[head].outputs_seen)
        model_error($sformatf("drain SnpRecall of line %010h while %s holds it", la, req_name(head)));
      smallest = (head >= 0 && reqs[head].active) ? reqs[head].entry_before : filter_get(la);
      largest  = line_barrier.exists(la) ? line_barrier[la] : smallest;
      rid = next_recall++;
      recalls[rid].la        = la;
      recalls[rid].hid       = hid;
      recalls[rid].allowed   = (holders(largest) | holders(smallest)) & drain_agents;
      recalls[rid].minimum   = holders(smallest) & drain_agents;
      recalls[rid].sent      = '0;
      recalls[rid].acked     = '0;
      recalls[rid].data_owed = '0;
      recalls[rid].data_got  = '0;
      recall_of_line[la]     = rid;
      recall_of_hid[hid]     = rid;
      drain_rids[rid]        = 1;
      if (recalls[rid].allowed == '0)
        model_error($sformatf("drain SnpRecall of line %010h, whose entry names no masked agent (%s)", la,
                              entry_name(largest)));
      if (trace) begin
        $display("refmodel: %0t drain HID %0d of line %010h, masked holders %h to %h", $time, hid, la,
                 recalls[rid].minimum, recalls[rid].allowed);
      end
    end

    rid = recall_of_line[la];
    if (!drain_agents[target])
      model_error($sformatf("drain SnpRecall of line %010h to agent %0d, which is not masked", la, target));
    else if (!recalls[rid].allowed[target])
      model_error($sformatf("drain SnpRecall of line %010h to agent %0d, which the filter does not name", la, target));
    if (recalls[rid].sent[target])
      model_error($sformatf("second SnpRecall of line %010h to agent %0d from HID %0d", la, target, hid));
    recalls[rid].sent[target] = 1'b1;
    snoop_recall[key(hid, target)] = rid;
    busy_key = {target[`BZ_AGENT_W-1:0], la};
    if (snoop_line_busy.exists(busy_key))
      model_error($sformatf("second snoop of line %010h outstanding toward agent %0d", la, target));
    snoop_line_busy[busy_key] = la;
    return 1;
  endfunction

  // A tracker HID bound to a new transaction ends the drain request that used it.
  function automatic void drain_hid_reused(int hid);
    if (recall_of_hid.exists(hid) && drain_rids.exists(recall_of_hid[hid]))
      close_recall(recall_of_hid[hid], "tracker reused");
  endfunction

  // the drain request ran ahead of any line transaction whose outputs are still to come
  function automatic bit drain_close(int rid, la_t la);
    int head;
    entry_t base;
    if (!drain_rids.exists(rid)) return 0;
    drain_rids.delete(rid);
    head = line_head(la);
    if (head >= 0 && reqs[head].active && !reqs[head].outputs_seen) base = reqs[head].entry_before;
    else base = filter_get(la);
    filter_set(la, drain_strip(base));
    if (line_barrier.exists(la)) line_barrier[la] = drain_strip(line_barrier[la]);
    return 1;
  endfunction

  // DONE: every drain request and every recall of a masked agent has finished, and the filter
  // names no masked agent
  function automatic void drain_done();
    int rids[$];
    int head;
    foreach (recalls[rid]) if (drain_rids.exists(rid) || (recalls[rid].allowed & drain_agents) != '0) rids.push_back(rid);
    foreach (rids[index]) close_recall(rids[index], "drain done");
    sync_drain_done();
    foreach (filter[la]) begin
      head = line_head(la);
      if (head >= 0 && drain_agents[reqs[head].agent]) continue;
      if ((holders(filter[la]) & drain_agents) != '0)
        model_error($sformatf("DONE while line %010h is %s, which names a masked agent", la, entry_name(filter[la])));
    end
  endfunction

  function automatic void drain_start();
    drain_state       = DRAIN_ACTIVE;
    drain_agents      = agents_of_groups(drain_mask_reg);
    drain_start_cycle = cycle;
    drain_done_seen   = 0;
    drain_starts++;
    if (trace) $display("refmodel: %0t drain of clusters %04h starts", $time, drain_mask_reg);
    foreach (reqs[id]) begin
      if (!reqs[id].rsp_done && drain_copy_op(reqs[id].op) && drain_agents[reqs[id].agent]) drain_class[id] = DRAIN_MAY_ERR;
    end
    sync_drain_start();
  endfunction

  function automatic void drain_stop();
    if (trace) $display("refmodel: %0t drain STOP, DONE %0s", $time, drain_done_seen ? "seen" : "not seen");
    foreach (reqs[id]) begin
      if (drain_class.exists(id) && !reqs[id].rsp_done)
        model_error($sformatf("STOP while %s, refused by the drain, is still open (not modelled)", req_name(id)));
    end
    if (drain_done_seen) begin
      drain_state  = DRAIN_IDLE;
      drain_agents = '0;
      sync_cancel_line.delete();
      sync_cancel_weak.delete();
    end else begin
      drain_state = DRAIN_STOPPING;
    end
  endfunction

  // apb transfer in its access phase
  function automatic void on_apb(bit write, logic [`BZ_APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                                 logic [31:0] rdata);
    sync_on_apb(write, addr, wdata, rdata);
    case ({addr[`BZ_APB_ADDR_W-1:2], 2'b00})
      12'h010: begin
        if (write) begin
          if (drain_state == DRAIN_IDLE) drain_mask_reg = wdata[`BZ_GROUPS-1:0];
        end else if (rdata != {16'd0, drain_mask_reg} && drain_state != DRAIN_STOPPING) begin
          model_error($sformatf("DRAIN_MASK reads %h, expected %h", rdata, drain_mask_reg));
        end
      end
      12'h014: begin
        if (write && wdata[0] && drain_state == DRAIN_IDLE && drain_init_done && drain_mask_reg != '0) drain_start();
        else if (write && wdata[1] && drain_state == DRAIN_ACTIVE) drain_stop();
      end
      12'h018: begin
        if (!write) begin
          if (drain_state == DRAIN_STOPPING) begin
            drain_state = rdata[0] ? DRAIN_ACTIVE : DRAIN_IDLE;
            if (drain_state == DRAIN_IDLE) drain_agents = '0;
          end
          if (rdata[0] != (drain_state == DRAIN_ACTIVE))
            model_error($sformatf("DRAIN_STATUS reads %h, the model has the drain %0s", rdata,
                                  drain_state == DRAIN_ACTIVE ? "active" : "idle"));
          if (rdata[2] && !rdata[0]) model_error($sformatf("DRAIN_STATUS reads %h, DONE without ACTIVE", rdata));
          if (rdata[2] && rdata[1]) model_error($sformatf("DRAIN_STATUS reads %h, DONE while the walk runs", rdata));
          if (rdata[2] && drain_state == DRAIN_ACTIVE && !drain_done_seen) begin
            drain_done_seen = 1;
            drain_done();
          end
        end
      end
      default: ;
    endcase
  endfunction

  // masked lines in the model, for tests
  function automatic int drain_named_lines(agents_t agents);
    int count;
    count = 0;
    foreach (filter[la]) if ((holders(filter[la]) & agents) != '0) count++;
    return count;
  endfunction
