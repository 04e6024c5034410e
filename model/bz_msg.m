-- message model of one line at one home with three agents

const
  NAGENT : 3;
  CHAIN : 6;

  -- true reproduces the rejected agent rule (a read for the line while the
  -- agent's own WriteBack or Evict of it is outstanding)
  REQ_DURING_WB : false;

type
  agent_t : 0..NAGENT-1;
  group_t : 0..1;
  slot_t : 0..CHAIN-1;
  count_t : 0..CHAIN;
  bal_t : -1..1;

  cache_t : enum { C_I, C_S, C_E, C_M };
  -- a value is either the last write or an older one
  data_t : enum { D_OLD, D_NEW };
  op_t : enum { OP_NONE, OP_RS, OP_RU, OP_UP, OP_RO, OP_WB, OP_EV };
  wbb_t : enum { WBB_EMPTY, WBB_FULL, WBB_GONE };
  snp_t : enum { SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE, SNP_INV, SNP_RECALL };
  grant_t : enum { G_COPY, G_S, G_E, G_M };
  wbrsp_t : enum { WR_COMP, WR_SENDDATA };
  fstate_t : enum { F_INV, F_UNIQUE, F_PTR, F_COARSE };

  agent_r : record
    cst : cache_t;
    v : data_t;
    rd : op_t;
    wb : op_t;
    wbb : wbb_t;
    wbv : data_t;
  end;

  filter_r : record
    st : fstate_t;
    own : agent_t;
    p1 : agent_t;
    grp : array [group_t] of boolean;
  end;

  entry_r : record
    who : agent_t;
    op : op_t;
  end;

  tracker_r : record
    act : boolean;
    who : agent_t;
    op : op_t;
    pend : array [agent_t] of boolean;
    dbal : bal_t;
    fwdto : agent_t;
    memsend : boolean;
    grant : grant_t;
    nodata : boolean;
    ackwait : boolean;
    wbwait : boolean;
    replied : boolean;
  end;

  recall_r : record
    act : boolean;
    pend : array [agent_t] of boolean;
    dbal : bal_t;
  end;

  snoop_r : record
    kind : snp_t;
    req : agent_t;
  end;

  data_r : record
    grant : grant_t;
    v : data_t;
  end;

  sresp_r : record
    fwded : boolean;
    dhome : boolean;
    wbb : boolean;
  end;

var
  ag : array [agent_t] of agent_r;
  filter : filter_r;
  chain : array [slot_t] of entry_r;
  nchain : count_t;
  trk : tracker_r;
  rcl : recall_r;
  mem : data_t;

  -- network, one slot per agent and message kind, delivered in any order
  req_rd : array [agent_t] of op_t;
  req_wb : array [agent_t] of op_t;
  snp : array [agent_t] of snoop_r;
  rsp_up : array [agent_t] of boolean;
  rsp_wb : array [agent_t] of wbrsp_t;
  cdat : array [agent_t] of data_r;
  sresp : array [agent_t] of sresp_r;
  sdat : array [agent_t] of data_t;
  wdat : array [agent_t] of data_t;
  cack : array [agent_t] of boolean;

  -- ghost state
  served_rd : array [agent_t] of boolean;
  served_wb : array [agent_t] of boolean;

-- helpers

function group_of(a : agent_t) : group_t;
begin
  if a < 2 then
    return 0;
  else
    return 1;
  endif;
end;

-- agent 1 mirrors agent 0 and leaves ReadOnce to it, to bound the run time;
-- with four agents, agents 1 to 3 only read, to reach a group snoop of a
-- surrendered write-back buffer
function issue_ok(a : agent_t; o : op_t) : boolean;
begin
  if NAGENT = 3 then
    return !(a = 1 & o = OP_RO);
  endif;
  return a = 0 | o = OP_RS | (a = 1 & (o = OP_RU | o = OP_RO));
end;

function is_read(o : op_t) : boolean;
begin
  return o = OP_RS | o = OP_RU | o = OP_UP | o = OP_RO;
end;

function names(a : agent_t) : boolean;
begin
  switch filter.st
  case F_INV:
    return false;
  case F_UNIQUE:
    return filter.own = a;
  case F_PTR:
    return filter.own = a | (!isundefined(filter.p1) & filter.p1 = a);
  case F_COARSE:
    return filter.grp[group_of(a)];
  endswitch;
  return false;
end;

procedure filter_inv();
begin
  undefine filter;
  filter.st := F_INV;
  for g : group_t do
    filter.grp[g] := false;
  endfor;
end;

procedure filter_unique(a : agent_t);
begin
  filter_inv();
  filter.st := F_UNIQUE;
  filter.own := a;
end;

procedure filter_ptr(a : agent_t);
begin
  filter_inv();
  filter.st := F_PTR;
  filter.own := a;
end;

procedure filter_ptr2(a : agent_t; b : agent_t);
begin
  filter_inv();
  filter.st := F_PTR;
  if a < b then
    filter.own := a;
    filter.p1 := b;
  else
    filter.own := b;
    filter.p1 := a;
  endif;
end;

procedure filter_add(r : agent_t);
var
  o : agent_t;
  p : agent_t;
begin
  switch filter.st
  case F_INV:
    filter_ptr(r);
  case F_UNIQUE:
    if filter.own != r then
      filter_ptr2(filter.own, r);
    endif;
  case F_PTR:
    if !names(r) then
      if isundefined(filter.p1) then
        filter_ptr2(filter.own, r);
      else
        o := filter.own;
        p := filter.p1;
        filter_inv();
        filter.st := F_COARSE;
        filter.grp[group_of(o)] := true;
        filter.grp[group_of(p)] := true;
        filter.grp[group_of(r)] := true;
      endif;
    endif;
  case F_COARSE:
    filter.grp[group_of(r)] := true;
  endswitch;
end;

-- removal where the entry is precise
procedure filter_remove(r : agent_t);
var
  p : agent_t;
begin
  switch filter.st
  case F_UNIQUE:
    if filter.own = r then
      filter_inv();
    endif;
  case F_PTR:
    if !isundefined(filter.p1) then
      if filter.own = r then
        filter_ptr(filter.p1);
      elsif filter.p1 = r then
        filter_ptr(filter.own);
      endif;
    elsif filter.own = r then
      filter_inv();
    endif;
  else
  endswitch;
end;

procedure age_other_copies(w : agent_t);
begin
  mem := D_OLD;
  for b : agent_t do
    if b != w & ag[b].cst != C_I then
      ag[b].v := D_OLD;
    endif;
    if ag[b].wbb = WBB_FULL then
      ag[b].wbv := D_OLD;
    endif;
    if !isundefined(cdat[b].grant) then
      cdat[b].v := D_OLD;
    endif;
    if !isundefined(sdat[b]) then
      sdat[b] := D_OLD;
    endif;
    if !isundefined(wdat[b]) then
      wdat[b] := D_OLD;
    endif;
  endfor;
end;

procedure tracker_idle();
begin
  undefine trk;
  trk.act := false;
  for a : agent_t do
    trk.pend[a] := false;
  endfor;
  trk.memsend := false;
  trk.nodata := false;
  trk.ackwait := false;
  trk.wbwait := false;
  trk.replied := false;
  trk.dbal := 0;
end;

procedure recall_idle();
begin
  undefine rcl;
  rcl.act := false;
  for a : agent_t do
    rcl.pend[a] := false;
  endfor;
  rcl.dbal := 0;
end;

procedure send_snoop(a : agent_t; k : snp_t; r : agent_t);
begin
  assert isundefined(snp[a].kind) "snoop slot overrun";
  snp[a].kind := k;
  if k = SNP_FWD_SHARED | k = SNP_FWD_UNIQUE | k = SNP_FWD_ONCE then
    snp[a].req := r;
  endif;
end;

procedure send_data(r : agent_t; g : grant_t; v : data_t);
begin
  assert isundefined(cdat[r].grant) "data slot overrun";
  assert v = D_NEW "data sent is not the last write";
  assert trk.act & trk.who = r & is_read(trk.op) "data sent with no read of the requester live";
  assert !served_rd[r] "second completion for one read";
  served_rd[r] := true;
  trk.replied := true;
  cdat[r].grant := g;
  cdat[r].v := v;
end;

procedure send_wbrsp(r : agent_t; k : wbrsp_t);
begin
  assert isundefined(rsp_wb[r]) "response slot overrun";
  assert !served_wb[r] "second completion for one write-back or evict";
  served_wb[r] := true;
  trk.replied := true;
  rsp_wb[r] := k;
end;

procedure send_snpdata(a : agent_t; v : data_t);
begin
  assert isundefined(sdat[a]) "snoop data slot overrun";
  assert v = D_NEW "dirty data is not the last write";
  sdat[a] := v;
end;

procedure snoop_others(r : agent_t; k : snp_t);
begin
  for a : agent_t do
    if a != r & names(a) then
      send_snoop(a, k, r);
      trk.pend[a] := true;
    endif;
  endfor;
end;

-- chain head lookup, the filter is written here
procedure lookup();
var
  r : agent_t;
  o : op_t;
  x : agent_t;
begin
  r := chain[0].who;
  o := chain[0].op;
  -- the refetch rows below are unreachable while agents hold reads behind their own write-backs
  assert !(is_read(o) & filter.st = F_UNIQUE & filter.own = r) "read from the line's own owner";
  tracker_idle();
  trk.act := true;
  trk.who := r;
  trk.op := o;

  switch o
  case OP_RS:
    trk.ackwait := true;
    if filter.st = F_INV | (filter.st = F_UNIQUE & filter.own = r) then
      trk.memsend := true;
      trk.grant := G_E;
      filter_unique(r);
    elsif filter.st = F_UNIQUE then
      x := filter.own;
      send_snoop(x, SNP_FWD_SHARED, r);
      trk.pend[x] := true;
      trk.fwdto := x;
      trk.grant := G_S;
      filter_ptr2(x, r);
    else
      trk.memsend := true;
      trk.grant := G_S;
      filter_add(r);
    endif;

  case OP_RU, OP_UP:
    trk.ackwait := true;
    if o = OP_UP & filter.st = F_PTR & names(r) then
      snoop_others(r, SNP_INV);
      trk.memsend := true;
      trk.nodata := true;
    elsif filter.st = F_UNIQUE & filter.own != r then
      x := filter.own;
      send_snoop(x, SNP_FWD_UNIQUE, r);
      trk.pend[x] := true;
      trk.fwdto := x;
      trk.grant := G_E;
    else
      snoop_others(r, SNP_INV);
      trk.memsend := true;
      trk.grant := G_E;
    endif;
    filter_unique(r);

  case OP_RO:
    trk.ackwait := true;
    trk.grant := G_COPY;
    if filter.st = F_UNIQUE & filter.own != r then
      x := filter.own;
      send_snoop(x, SNP_FWD_ONCE, r);
      trk.pend[x] := true;
      trk.fwdto := x;
    else
      trk.memsend := true;
    endif;

  case OP_WB:
    cover "WriteBack finds its owner gone" !(filter.st = F_UNIQUE & filter.own = r);
    if filter.st = F_UNIQUE & filter.own = r then
      send_wbrsp(r, WR_SENDDATA);
      trk.wbwait := true;
      filter_inv();
    else
      send_wbrsp(r, WR_COMP);
      filter_remove(r);
    endif;

  case OP_EV:
    send_wbrsp(r, WR_COMP);
    filter_remove(r);

  else
    Error "chain entry without a request";
  endswitch;
end;

function tracker_acks_done() : boolean;
begin
  return forall a : agent_t do !trk.pend[a] endforall;
end;

function recall_acks_done() : boolean;
begin
  return forall a : agent_t do !rcl.pend[a] endforall;
end;

function net_quiet() : boolean;
begin
  return forall a : agent_t do
    isundefined(snp[a].kind) & isundefined(rsp_wb[a]) & !rsp_up[a]
    & isundefined(cdat[a].grant) & isundefined(sresp[a].fwded)
    & isundefined(sdat[a]) & isundefined(wdat[a]) & !cack[a]
  endforall;
end;

function home_quiet() : boolean;
begin
  return !trk.act & !rcl.act & net_quiet();
end;

function chain_count(a : agent_t; rd : boolean) : count_t;
var
  n : count_t;
begin
  n := 0;
  for i : slot_t do
    if i < nchain then
      if chain[i].who = a & is_read(chain[i].op) = rd then
        n := n + 1;
      endif;
    endif;
  endfor;
  -- an answered head no longer stands for the agent's request
  if trk.act & trk.replied & trk.who = a & is_read(trk.op) = rd then
    n := n - 1;
  endif;
  return n;
end;

function holds(a : agent_t) : boolean;
begin
  return ag[a].cst != C_I | ag[a].wbb = WBB_FULL;
end;

function covered(a : agent_t) : boolean;
begin
  return names(a) | (trk.act & trk.pend[a]) | (rcl.act & rcl.pend[a])
    | (trk.act & trk.wbwait & trk.who = a);
end;

function dirty_somewhere() : boolean;
begin
  return exists a : agent_t do
    ag[a].cst = C_M | ag[a].wbb = WBB_FULL
    | !isundefined(sdat[a]) | !isundefined(wdat[a])
    | (!isundefined(cdat[a].grant) & cdat[a].grant = G_M)
  endexists;
end;

-- agent state allowed for an agent the quiet filter does not name
function idle_holder_free(a : agent_t) : boolean;
begin
  return ag[a].cst = C_I & ag[a].wbb != WBB_FULL;
end;

startstate "reset"
begin
  for a : agent_t do
    ag[a].cst := C_I;
    undefine ag[a].v;
    ag[a].rd := OP_NONE;
    ag[a].wb := OP_NONE;
    ag[a].wbb := WBB_EMPTY;
    undefine ag[a].wbv;
    undefine req_rd[a];
    undefine req_wb[a];
    undefine snp[a];
    rsp_up[a] := false;
    undefine rsp_wb[a];
    undefine cdat[a];
    undefine sresp[a];
    undefine sdat[a];
    undefine wdat[a];
    cack[a] := false;
    served_rd[a] := false;
    served_wb[a] := false;
  endfor;
  filter_inv();
  for i : slot_t do
    undefine chain[i];
  endfor;
  nchain := 0;
  tracker_idle();
  recall_idle();
  mem := D_NEW;
end;

-- agents

ruleset a : agent_t do

  rule "agent issues ReadShared"
    issue_ok(a, OP_RS) & ag[a].cst = C_I & ag[a].rd = OP_NONE & (ag[a].wb = OP_NONE | REQ_DURING_WB)
  ==>
  begin
    ag[a].rd := OP_RS;
    served_rd[a] := false;
    req_rd[a] := OP_RS;
  end;

  rule "agent issues ReadUnique"
    issue_ok(a, OP_RU) & ag[a].cst = C_I & ag[a].rd = OP_NONE & (ag[a].wb = OP_NONE | REQ_DURING_WB)
  ==>
  begin
    ag[a].rd := OP_RU;
    served_rd[a] := false;
    req_rd[a] := OP_RU;
  end;

  rule "agent issues ReadOnce"
    issue_ok(a, OP_RO) & ag[a].cst = C_I & ag[a].rd = OP_NONE & (ag[a].wb = OP_NONE | REQ_DURING_WB)
  ==>
  begin
    ag[a].rd := OP_RO;
    served_rd[a] := false;
    req_rd[a] := OP_RO;
  end;

  rule "agent issues Upgrade"
    issue_ok(a, OP_UP) & ag[a].cst = C_S & ag[a].rd = OP_NONE & ag[a].wb = OP_NONE
  ==>
  begin
    ag[a].rd := OP_UP;
    served_rd[a] := false;
    req_rd[a] := OP_UP;
  end;

  rule "agent issues WriteBack"
    issue_ok(a, OP_WB) & ag[a].cst = C_M & ag[a].rd = OP_NONE & ag[a].wb = OP_NONE
  ==>
  begin
    ag[a].wb := OP_WB;
    ag[a].wbb := WBB_FULL;
    ag[a].wbv := ag[a].v;
    ag[a].cst := C_I;
    undefine ag[a].v;
    served_wb[a] := false;
    req_wb[a] := OP_WB;
  end;

  rule "agent issues Evict"
    issue_ok(a, OP_EV) & (ag[a].cst = C_S | ag[a].cst = C_E) & ag[a].rd = OP_NONE & ag[a].wb = OP_NONE
  ==>
  begin
    ag[a].wb := OP_EV;
    ag[a].cst := C_I;
    undefine ag[a].v;
    served_wb[a] := false;
    req_wb[a] := OP_EV;
  end;

  rule "agent drops shared line"
    ag[a].cst = C_S & ag[a].rd = OP_NONE
  ==>
  begin
    ag[a].cst := C_I;
    undefine ag[a].v;
  end;

  rule "agent stores"
    ag[a].cst = C_E | ag[a].cst = C_M
  ==>
  begin
    ag[a].cst := C_M;
    ag[a].v := D_NEW;
    age_other_copies(a);
  end;

  rule "agent takes CompData"
    !isundefined(cdat[a].grant)
  ==>
  var
    g : grant_t;
    v : data_t;
  begin
    g := cdat[a].grant;
    v := cdat[a].v;
    undefine cdat[a];
    switch ag[a].rd
    case OP_RS:
      if g != G_S & g != G_E then
        Error "ReadShared granted a wrong state";
      endif;
    case OP_RU, OP_UP:
      if g != G_E & g != G_M then
        Error "ReadUnique granted a wrong state";
      endif;
    case OP_RO:
      if g != G_COPY then
        Error "ReadOnce granted a wrong state";
      endif;
    else
      Error "CompData with no read outstanding";
    endswitch;
    cover "Upgrade answered with data" ag[a].rd = OP_UP;
    if g != G_COPY then
      assert v = D_NEW "read returned a stale value";
      switch g
      case G_S:
        ag[a].cst := C_S;
      case G_E:
        ag[a].cst := C_E;
      case G_M:
        ag[a].cst := C_M;
      endswitch;
      ag[a].v := v;
    endif;
    ag[a].rd := OP_NONE;
    assert !cack[a] "ack slot overrun";
    cack[a] := true;
  end;

  rule "agent takes Upgrade Comp"
    rsp_up[a]
  ==>
  begin
    rsp_up[a] := false;
    if ag[a].rd != OP_UP | ag[a].cst != C_S then
      Error "Upgrade Comp without a shared copy";
    endif;
    ag[a].cst := C_E;
    ag[a].rd := OP_NONE;
    assert !cack[a] "ack slot overrun";
    cack[a] := true;
  end;

  rule "agent takes write-back response"
    !isundefined(rsp_wb[a])
  ==>
  var
    k : wbrsp_t;
  begin
    k := rsp_wb[a];
    undefine rsp_wb[a];
    switch ag[a].wb
    case OP_WB:
      if k = WR_SENDDATA then
        if ag[a].wbb != WBB_FULL then
          Error "SendData for a surrendered write-back buffer";
        endif;
        assert isundefined(wdat[a]) "write data slot overrun";
        wdat[a] := ag[a].wbv;
      elsif ag[a].wbb = WBB_FULL then
        Error "WriteBack completed without its data";
      endif;
      ag[a].wbb := WBB_EMPTY;
      undefine ag[a].wbv;
    case OP_EV:
      if k != WR_COMP then
        Error "SendData for an Evict";
      endif;
    else
      Error "write-back response with nothing outstanding";
    endswitch;
    ag[a].wb := OP_NONE;
  end;

  rule "agent answers snoop"
    !isundefined(snp[a].kind)
  ==>
  var
    k : snp_t;
    r : agent_t;
    fw : boolean;
    dh : boolean;
    wb : boolean;
  begin
    k := snp[a].kind;
    if k = SNP_FWD_SHARED | k = SNP_FWD_UNIQUE | k = SNP_FWD_ONCE then
      r := snp[a].req;
    endif;
    undefine snp[a];
    fw := false;
    dh := false;
    wb := false;

    if ag[a].wbb = WBB_FULL then
      -- first snoop surrenders the write-back buffer
      cover "write-back buffer meets SnpFwdShared" k = SNP_FWD_SHARED;
      cover "write-back buffer meets SnpFwdUnique" k = SNP_FWD_UNIQUE;
      cover "write-back buffer meets SnpFwdOnce" k = SNP_FWD_ONCE;
      cover "write-back buffer meets SnpRecall" k = SNP_RECALL;
      wb := true;
      switch k
      case SNP_FWD_SHARED:
        send_data(r, G_S, ag[a].wbv);
        send_snpdata(a, ag[a].wbv);
        fw := true;
        dh := true;
      case SNP_FWD_ONCE:
        send_data(r, G_COPY, ag[a].wbv);
        send_snpdata(a, ag[a].wbv);
        fw := true;
        dh := true;
      case SNP_FWD_UNIQUE:
        send_data(r, G_M, ag[a].wbv);
        fw := true;
      else
        send_snpdata(a, ag[a].wbv);
        dh := true;
      endswitch;
      ag[a].wbb := WBB_GONE;
      undefine ag[a].wbv;
    else
      switch ag[a].cst
      case C_I:
        -- a group snoop reaches a surrendered buffer only with four agents
        cover "snoop after the write-back buffer was surrendered" ag[a].wbb = WBB_GONE | NAGENT = 3;
        cover "snoop meets an Evict in flight" ag[a].wb = OP_EV;
        cover "snoop meets a read in flight" ag[a].rd != OP_NONE;
        cover "group snoop reaches an agent without a copy"
          k = SNP_INV & ag[a].wb = OP_NONE & filter.st = F_UNIQUE;
      case C_S:
        if k = SNP_INV | k = SNP_RECALL then
          ag[a].cst := C_I;
          undefine ag[a].v;
        else
          Error "forward reached a shared copy";
        endif;
      case C_E, C_M:
        switch k
        case SNP_FWD_SHARED:
          send_data(r, G_S, ag[a].v);
          fw := true;
          if ag[a].cst = C_M then
            send_snpdata(a, ag[a].v);
            dh := true;
          endif;
          ag[a].cst := C_S;
        case SNP_FWD_UNIQUE:
          if ag[a].cst = C_M then
            send_data(r, G_M, ag[a].v);
          else
            send_data(r, G_E, ag[a].v);
          endif;
          fw := true;
          ag[a].cst := C_I;
          undefine ag[a].v;
        case SNP_FWD_ONCE:
          send_data(r, G_COPY, ag[a].v);
          fw := true;
        else
          if ag[a].cst = C_M then
            send_snpdata(a, ag[a].v);
            dh := true;
          endif;
          ag[a].cst := C_I;
          undefine ag[a].v;
        endswitch;
      endswitch;
    endif;

    assert isundefined(sresp[a].fwded) "snoop response slot overrun";
    sresp[a].fwded := fw;
    sresp[a].dhome := dh;
    sresp[a].wbb := wb;
  end;

endruleset;

-- home

ruleset a : agent_t do

  rule "home accepts read request"
    !isundefined(req_rd[a]) & nchain < CHAIN
  ==>
  begin
    chain[nchain].who := a;
    chain[nchain].op := req_rd[a];
    nchain := nchain + 1;
    undefine req_rd[a];
  end;

  rule "home accepts write-back or evict"
    !isundefined(req_wb[a]) & nchain < CHAIN
  ==>
  begin
    chain[nchain].who := a;
    chain[nchain].op := req_wb[a];
    nchain := nchain + 1;
    undefine req_wb[a];
  end;

  rule "home takes snoop response"
    !isundefined(sresp[a].fwded)
  ==>
  var
    s : sresp_r;
  begin
    s := sresp[a];
    undefine sresp[a];
    if trk.act & trk.pend[a] then
      trk.pend[a] := false;
      if s.dhome then
        trk.dbal := trk.dbal + 1;
      endif;
      if !isundefined(trk.fwdto) & trk.fwdto = a then
        if !s.fwded then
          cover "forward comes back without data" true;
          trk.memsend := true;
        endif;
      endif;
      if s.wbb then
        filter_remove(a);
      endif;
    elsif rcl.act & rcl.pend[a] then
      rcl.pend[a] := false;
      if s.dhome then
        rcl.dbal := rcl.dbal + 1;
      endif;
    else
      Error "unexpected snoop response";
    endif;
  end;

  rule "home takes snoop data"
    !isundefined(sdat[a])
  ==>
  begin
    if trk.act & (trk.pend[a] | trk.dbal = 1) then
      trk.dbal := trk.dbal - 1;
    elsif rcl.act & (rcl.pend[a] | rcl.dbal = 1) then
      rcl.dbal := rcl.dbal - 1;
    else
      Error "unexpected snoop data";
    endif;
    mem := sdat[a];
    undefine sdat[a];
  end;

  rule "home takes write data"
    !isundefined(wdat[a])
  ==>
  begin
    if !(trk.act & trk.wbwait & trk.who = a) then
      Error "unexpected write data";
    endif;
    assert wdat[a] = D_NEW "write-back data is not the last write";
    mem := wdat[a];
    undefine wdat[a];
    trk.wbwait := false;
  end;

  rule "home takes CompAck"
    cack[a]
  ==>
  begin
    if !(trk.act & trk.ackwait & trk.who = a & trk.replied) then
      Error "unexpected CompAck";
    endif;
    cack[a] := false;
    trk.ackwait := false;
  end;

endruleset;

rule "tracker looks up chain head"
  !trk.act & !rcl.act & nchain > 0
==>
begin
  lookup();
end;

rule "tracker answers from memory"
  trk.act & trk.memsend & tracker_acks_done() & trk.dbal = 0
==>
begin
  trk.memsend := false;
  if trk.nodata then
    cover "Upgrade completes without data" true;
    assert !rsp_up[trk.who] "response slot overrun";
    assert !served_rd[trk.who] "second completion for one read";
    served_rd[trk.who] := true;
    trk.replied := true;
    rsp_up[trk.who] := true;
  else
    assert mem = D_NEW "memory is stale when read";
    send_data(trk.who, trk.grant, mem);
  endif;
end;

rule "tracker completes"
  trk.act & tracker_acks_done() & trk.dbal = 0 & !trk.memsend
  & !trk.ackwait & !trk.wbwait
==>
begin
  assert trk.replied "request completed without an answer";
  for i : slot_t do
    if i + 1 < nchain then
      chain[i] := chain[i + 1];
    endif;
  endfor;
  nchain := nchain - 1;
  undefine chain[nchain];
  tracker_idle();
end;

-- victim back-invalidation, only while no tracker holds the line
rule "recall starts"
  !trk.act & !rcl.act & filter.st != F_INV
==>
begin
  cover "recall with a request waiting" nchain > 0;
  cover "recall of a coarse entry" filter.st = F_COARSE;
  recall_idle();
  rcl.act := true;
  for a : agent_t do
    if names(a) then
      send_snoop(a, SNP_RECALL, a);
      rcl.pend[a] := true;
    endif;
  endfor;
  filter_inv();
end;

rule "recall ends"
  rcl.act & recall_acks_done() & rcl.dbal = 0
==>
begin
  recall_idle();
end;

-- invariants

invariant "one writer or many readers"
  forall a : agent_t do
    (ag[a].cst = C_E | ag[a].cst = C_M) ->
      forall b : agent_t do b != a -> ag[b].cst = C_I endforall
  endforall;

invariant "every held line is covered"
  forall a : agent_t do holds(a) -> covered(a) endforall;

invariant "every copy holds the last write"
  forall a : agent_t do
    (ag[a].cst != C_I -> ag[a].v = D_NEW)
    & (ag[a].wbb = WBB_FULL -> ag[a].wbv = D_NEW)
  endforall;

invariant "memory is current when no dirty copy exists"
  !dirty_somewhere() -> mem = D_NEW;

invariant "each request is in exactly one place until answered"
  forall a : agent_t do
    (ag[a].rd != OP_NONE & !served_rd[a] ->
       (isundefined(req_rd[a]) & chain_count(a, true) = 1)
       | (!isundefined(req_rd[a]) & chain_count(a, true) = 0))
    & (ag[a].wb != OP_NONE & !served_wb[a] ->
       (isundefined(req_wb[a]) & chain_count(a, false) = 1)
       | (!isundefined(req_wb[a]) & chain_count(a, false) = 0))
    & (ag[a].rd = OP_NONE -> isundefined(req_rd[a]) & chain_count(a, true) = 0)
    & (ag[a].wb = OP_NONE -> isundefined(req_wb[a]) & chain_count(a, false) = 0)
  endforall;

invariant "only the chain head has a tracker"
  trk.act -> (nchain > 0 & chain[0].who = trk.who & chain[0].op = trk.op);

invariant "tracker and recall never both hold the line"
  !(trk.act & rcl.act);

-- legal configurations of a quiet home, per filter state
invariant "legal configuration, invalid"
  home_quiet() & filter.st = F_INV ->
    forall a : agent_t do idle_holder_free(a) endforall;

invariant "legal configuration, unique"
  home_quiet() & filter.st = F_UNIQUE ->
    forall a : agent_t do
      (a = filter.own ->
         ((ag[a].cst = C_E | ag[a].cst = C_M) & ag[a].rd = OP_NONE & ag[a].wb = OP_NONE)
         | (ag[a].cst = C_I & ag[a].wb = OP_WB & ag[a].wbb = WBB_FULL)
         | (ag[a].cst = C_I & ag[a].wb = OP_EV))
      & (a != filter.own -> idle_holder_free(a))
    endforall;

invariant "legal configuration, shared"
  home_quiet() & (filter.st = F_PTR | filter.st = F_COARSE) ->
    forall a : agent_t do
      (names(a) -> (ag[a].cst = C_S | ag[a].cst = C_I) & ag[a].wbb != WBB_FULL)
      & (!names(a) -> idle_holder_free(a))
    endforall;

invariant "pointer entries are ordered"
  filter.st = F_PTR & !isundefined(filter.p1) -> filter.own < filter.p1;

liveness "every request can complete"
  home_quiet() & nchain = 0
  & forall a : agent_t do ag[a].rd = OP_NONE & ag[a].wb = OP_NONE endforall;
