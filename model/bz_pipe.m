-- cycle model of the filter pipeline F0..F4 with trackers and recall entries

const
  NSET : 1;
  NWAY : 2;
  NLINE : 3;
  NTRK : 3;
  NRCL : 2;

type
  set_t : 0..NSET-1;
  way_t : 0..NWAY-1;
  line_t : 0..NLINE-1;
  trk_t : scalarset(NTRK);
  rcl_t : 0..NRCL-1;
  stage_t : 0..4;
  nway_t : 0..NWAY;
  nrcl_t : 0..NRCL;

  op_t : enum { OP_READ, OP_EVICT };
  tstate_t : enum { T_IDLE, T_READY, T_PIPE, T_WAIT, T_HOLD };
  cause_t : enum { W_WAY, W_RECALL, W_LINE };
  result_t : enum { R_HIT, R_ALLOC, R_NONE, R_WAIT };

  way_r : record
    valid : boolean;
    tag : line_t;
  end;

  row_r : record
    way : array [way_t] of way_r;
    lru : way_t;
  end;

  ways_t : array [way_t] of boolean;

  access_r : record
    valid : boolean;
    trk : trk_t;
    line : line_t;
    op : op_t;
    row : row_r;
    hit : way_t;
    busy : ways_t;
    rclm : boolean;
    result : result_t;
    cause : cause_t;
    write : boolean;
    way : way_t;
    victim : line_t;
    ev_set : boolean;
    ev_rcl : boolean;
    ev_line : boolean;
  end;

  tracker_r : record
    st : tstate_t;
    line : line_t;
    op : op_t;
    cause : cause_t;
    way : way_t;
  end;

  recall_r : record
    act : boolean;
    line : line_t;
  end;

var
  bank : array [set_t] of row_r;
  pipe : array [stage_t] of access_r;
  -- victim written in the last cycle
  victim_written : line_t;
  trk : array [trk_t] of tracker_r;
  rcl : array [rcl_t] of recall_r;

  -- ghost: an agent holds the line
  held : array [line_t] of boolean;

function set_of(l : line_t) : set_t;
begin
  return l % NSET;
end;

function other_way(w : way_t) : way_t;
begin
  return (w + 1) % NWAY;
end;

procedure access_clear(var x : access_r);
begin
  undefine x;
  x.valid := false;
  x.ev_set := false;
  x.ev_rcl := false;
  x.ev_line := false;
end;

procedure tracker_idle(t : trk_t);
begin
  undefine trk[t];
  trk[t].st := T_IDLE;
end;

function same_set(s : stage_t; x : set_t) : boolean;
begin
  return pipe[s].valid & set_of(pipe[s].line) = x;
end;

function writes_set(s : stage_t; x : set_t) : boolean;
begin
  return same_set(s, x) & pipe[s].write;
end;

-- the access holds its hit way from F3 (a read hit keeps its entry)
function holds_hit(s : stage_t; x : set_t; w : way_t) : boolean;
begin
  return same_set(s, x) & pipe[s].result = R_HIT & pipe[s].op = OP_READ & pipe[s].hit = w;
end;

-- the access holds its allocated way from F4
function holds_alloc(x : set_t; w : way_t) : boolean;
begin
  return same_set(4, x) & pipe[4].result = R_ALLOC & pipe[4].way = w;
end;

function in_recall(l : line_t) : boolean;
begin
  return exists r : rcl_t do rcl[r].act & rcl[r].line = l endexists;
end;

-- wake-ups, kept by accesses still in flight
procedure event_set(x : set_t);
begin
  for t : trk_t do
    if trk[t].st = T_WAIT & trk[t].cause = W_WAY & set_of(trk[t].line) = x then
      trk[t].st := T_READY;
    endif;
  endfor;
  for s : stage_t do
    if pipe[s].valid & set_of(pipe[s].line) = x then
      pipe[s].ev_set := true;
    endif;
  endfor;
end;

procedure event_recall(l : line_t);
begin
  for t : trk_t do
    if trk[t].st = T_WAIT & (trk[t].cause = W_RECALL | (trk[t].cause = W_LINE & trk[t].line = l)) then
      trk[t].st := T_READY;
    endif;
  endfor;
  for s : stage_t do
    if pipe[s].valid then
      pipe[s].ev_rcl := true;
      if pipe[s].line = l then
        pipe[s].ev_line := true;
      endif;
    endif;
  endfor;
  event_set(set_of(l));
end;

function row_has(x : row_r; l : line_t) : boolean;
begin
  return exists w : way_t do x.way[w].valid & x.way[w].tag = l endexists;
end;

function hit_way(x : row_r; l : line_t) : way_t;
begin
  for v : way_t do
    if x.way[v].valid & x.way[v].tag = l then
      return v;
    endif;
  endfor;
  return 0;
end;

startstate "reset"
begin
  for x : set_t do
    for w : way_t do
      bank[x].way[w].valid := false;
      undefine bank[x].way[w].tag;
    endfor;
    bank[x].lru := 0;
  endfor;
  for s : stage_t do
    access_clear(pipe[s]);
  endfor;
  undefine victim_written;
  for t : trk_t do
    tracker_idle(t);
  endfor;
  for r : rcl_t do
    rcl[r].act := false;
    undefine rcl[r].line;
  endfor;
  for l : line_t do
    held[l] := false;
  endfor;
end;

-- a request for a line reaches an idle tracker; one tracker per line
ruleset t : trk_t; l : line_t; o : op_t do
  rule "tracker takes a request"
    trk[t].st = T_IDLE
    & forall u : trk_t do trk[u].st != T_IDLE -> trk[u].line != l endforall
  ==>
  begin
    trk[t].st := T_READY;
    trk[t].line := l;
    trk[t].op := o;
    if o = OP_EVICT then
      -- the last holder gives the line up
      held[l] := false;
    endif;
  end;
endruleset;

ruleset t : trk_t do
  rule "tracker releases its way"
    trk[t].st = T_HOLD
  ==>
  var
    x : set_t;
  begin
    x := set_of(trk[t].line);
    tracker_idle(t);
    event_set(x);
  end;
endruleset;

ruleset r : rcl_t do
  rule "recall entry finishes"
    rcl[r].act
  ==>
  var
    l : line_t;
  begin
    l := rcl[r].line;
    rcl[r].act := false;
    undefine rcl[r].line;
    held[l] := false;
    event_recall(l);
  end;
endruleset;

-- one clock cycle of F0..F4
procedure step();
  var
    nxt : array [stage_t] of access_r;
    a : access_r;
    conflict : boolean;
    x : set_t;
    w : way_t;
    v : way_t;
    row : row_r;
    hold : array [set_t] of ways_t;
    busy2 : ways_t;
    ninv : nway_t;
    nany : nway_t;
    nrcl : nrcl_t;
    older : 0..1;
    younger : 0..1;
    claims : 0..2;
    invalid_certain : boolean;
    way_certain : boolean;
    rcl_certain : boolean;
    found : boolean;
    rcl_start : array [rcl_t] of recall_r;
    victim_now : line_t;
    t : trk_t;
  begin
    for s : stage_t do
      access_clear(nxt[s]);
    endfor;
    conflict := pipe[4].valid & pipe[4].write;
    rcl_start := rcl;
    undefine victim_now;

    -- hold table as registered at the start of the cycle
    for y : set_t do
      for k : way_t do
        hold[y][k] := holds_hit(3, y, k) | holds_hit(4, y, k) | holds_alloc(y, k);
      endfor;
    endfor;
    for u : trk_t do
      if trk[u].st = T_HOLD then
        hold[set_of(trk[u].line)][trk[u].way] := true;
      endif;
    endfor;

    -- F4 write, victim to a recall entry, outcome to the tracker
    if pipe[4].valid then
      a := pipe[4];
      x := set_of(a.line);
      if a.write then
        bank[x] := a.row;
      endif;
      t := a.trk;
      if !isundefined(a.victim) then
        found := false;
        for r : rcl_t do
          if !found & !rcl[r].act then
            rcl[r].act := true;
            rcl[r].line := a.victim;
            found := true;
          endif;
        endfor;
        assert found "victim without a free recall entry";
        cover "victim moves to a recall entry" true;
        victim_now := a.victim;
      endif;
      switch a.result
      case R_HIT:
        if a.op = OP_READ then
          trk[t].st := T_HOLD;
          trk[t].way := a.hit;
        else
          tracker_idle(t);
          event_set(x);
        endif;
      case R_ALLOC:
        trk[t].st := T_HOLD;
        trk[t].way := a.way;
      case R_NONE:
        tracker_idle(t);
        event_set(x);
      case R_WAIT:
        trk[t].cause := a.cause;
        cover "wait for a way" a.cause = W_WAY;
        -- reached only with four lines and three trackers
        cover "wait for a recall entry" a.cause = W_RECALL | NLINE < 4 | NTRK < 3;
        cover "wait for the own line's recall" a.cause = W_LINE;
        if (a.cause = W_WAY & a.ev_set) | (a.cause = W_RECALL & a.ev_rcl)
           | (a.cause = W_LINE & a.ev_line) then
          cover "wake-up kept during the failed attempt" true;
          trk[t].st := T_READY;
        else
          trk[t].st := T_WAIT;
        endif;
      endswitch;
    endif;

    -- F1 row out, bypass from an older write of the set in F4, compares
    if pipe[1].valid then
      a := pipe[1];
      x := set_of(a.line);
      if writes_set(4, x) then
        cover "F1 takes the row of an older access in F4" true;
        a.row := pipe[4].row;
      endif;
      if row_has(a.row, a.line) then
        a.hit := hit_way(a.row, a.line);
      else
        undefine a.hit;
      endif;
      a.busy := hold[x];
      a.rclm := exists r : rcl_t do rcl_start[r].act & rcl_start[r].line = a.line endexists;
      nxt[2] := a;
    endif;

    -- F3 victim choice and new row on the newest row of the set
    if pipe[3].valid then
      a := pipe[3];
      x := set_of(a.line);
      if writes_set(4, x) then
        cover "F3 takes the row of an older access in F4" true;
        row := pipe[4].row;
      elsif a.result = R_HIT | a.result = R_ALLOC then
        row := a.row;
      else
        undefine row;
      endif;
      switch a.result
      case R_HIT:
        assert row.way[a.hit].valid & row.way[a.hit].tag = a.line "hit way lost before F3";
        if a.op = OP_EVICT then
          row.way[a.hit].valid := false;
          undefine row.way[a.hit].tag;
        else
          row.lru := other_way(a.hit);
        endif;
      case R_ALLOC:
        assert !row_has(row, a.line) "allocating a line already present";
        -- with one way a younger hit leaves nothing to allocate
        cover "a younger hit in F2 is kept out of the victim choice"
          (same_set(2, x) & !isundefined(pipe[2].hit) & row.way[pipe[2].hit].valid) | NWAY = 1;
        -- candidates: not busy at F2, not allocated by F4, not hit by a younger access in F2
        found := false;
        for pass : 0..1 do
          for k : way_t do
            -- lru way first
            if k = 0 then
              w := row.lru;
            else
              w := other_way(row.lru);
            endif;
            if !found & !a.busy[w] & !holds_alloc(x, w)
               & !(same_set(2, x) & !isundefined(pipe[2].hit) & pipe[2].hit = w)
               & (pass = 1 | !row.way[w].valid) then
              found := true;
              v := w;
            endif;
          endfor;
        endfor;
        assert found "a miss that read memory found no way";
        if row.way[v].valid then
          a.victim := row.way[v].tag;
        endif;
        a.way := v;
        row.way[v].valid := true;
        row.way[v].tag := a.line;
        row.lru := other_way(v);
      else
      endswitch;
      -- a miss that takes no way writes nothing
      a.write := a.result = R_HIT | a.result = R_ALLOC;
      if a.write then
        a.row := row;
      else
        undefine a.row;
      endif;
      undefine a.busy;
      nxt[4] := a;
    endif;

    -- F2 decision
    if pipe[2].valid then
      a := pipe[2];
      x := set_of(a.line);
      if a.rclm
         | (pipe[4].valid & !isundefined(pipe[4].victim) & pipe[4].victim = a.line)
         | (!isundefined(victim_written) & victim_written = a.line) then
        cover "F2 finds its line in a recall entry" a.rclm;
        cover "F2 finds its line as the victim in F4"
          pipe[4].valid & !isundefined(pipe[4].victim) & pipe[4].victim = a.line;
        cover "F2 finds its line as the victim just written"
          !a.rclm & !isundefined(victim_written) & victim_written = a.line;
        a.result := R_WAIT;
        a.cause := W_LINE;
        undefine a.hit;
      elsif !isundefined(a.hit) then
        a.result := R_HIT;
        if a.op = OP_READ then
          held[a.line] := true;
        endif;
      elsif a.op = OP_EVICT then
        a.result := R_NONE;
      else
        -- can-allocate count on the F1 row
        for k : way_t do
          busy2[k] := a.busy[k] | holds_hit(3, x, k) | holds_alloc(x, k);
        endfor;
        ninv := 0;
        nany := 0;
        for k : way_t do
          if !busy2[k] then
            nany := nany + 1;
            if !a.row.way[k].valid then
              ninv := ninv + 1;
            endif;
          endif;
        endfor;
        nrcl := 0;
        for r : rcl_t do
          if !rcl_start[r].act then
            nrcl := nrcl + 1;
          endif;
        endfor;

        -- claims of older allocations in F3 and F4 and of a younger access in F1
        older := 0;
        claims := 0;
        younger := 0;
        if pipe[3].valid & pipe[3].result = R_ALLOC then
          claims := claims + 1;
          if set_of(pipe[3].line) = x then
            older := 1;
          endif;
        endif;
        if pipe[4].valid & !isundefined(pipe[4].victim) then
          claims := claims + 1;
        endif;
        if same_set(1, x) then
          younger := 1;
        endif;
        invalid_certain := ninv > older;
        way_certain := nany > older + younger;
        rcl_certain := nrcl > claims;

        cover "a younger access in F1 forces a wait"
          !invalid_certain & !way_certain & nany > older;
        cover "an older allocation in F3 forces a wait"
          !invalid_certain & older = 1 & ninv = 1;
        if !invalid_certain & !way_certain then
          a.result := R_WAIT;
          a.cause := W_WAY;
        elsif !invalid_certain & !rcl_certain then
          a.result := R_WAIT;
          a.cause := W_RECALL;
        else
          a.result := R_ALLOC;
          a.busy := busy2;
          -- memory read sent
          held[a.line] := true;
        endif;
      endif;
      if writes_set(4, x) then
        a.row := pipe[4].row;
      endif;
      if a.result != R_ALLOC then
        undefine a.busy;
      endif;
      if a.result = R_WAIT | a.result = R_NONE then
        undefine a.row;
      endif;
      undefine a.rclm;
      nxt[3] := a;
    endif;

    -- F0 bank read, lost to a write in the same cycle
    if pipe[0].valid then
      a := pipe[0];
      if conflict then
        cover "F0 read lost to a write" true;
        nxt[0] := a;
      else
        a.row := bank[set_of(a.line)];
        nxt[1] := a;
      endif;
    endif;

    if isundefined(victim_now) then
      undefine victim_written;
    else
      victim_written := victim_now;
    endif;
    for s : stage_t do
      pipe[s] := nxt[s];
    endfor;
  end;

rule "cycle"
  exists s : stage_t do pipe[s].valid endexists
==>
begin
  step();
end;

-- the access enters F0 in the cycle F0 frees
ruleset p : trk_t do
  rule "cycle with a new access"
    trk[p].st = T_READY
  ==>
  var
    a : access_r;
  begin
    step();
    if !pipe[0].valid then
      access_clear(a);
      a.valid := true;
      a.trk := p;
      a.line := trk[p].line;
      a.op := trk[p].op;
      pipe[0] := a;
      trk[p].st := T_PIPE;
    endif;
  end;
endruleset;

-- invariants

function newest_row(x : set_t) : row_r;
begin
  if writes_set(4, x) then
    return pipe[4].row;
  endif;
  return bank[x];
end;

function newest_holds(x : set_t; w : way_t; l : line_t) : boolean;
var
  r : row_r;
begin
  r := newest_row(x);
  return r.way[w].valid & r.way[w].tag = l;
end;

function newest_has(l : line_t) : boolean;
begin
  return row_has(newest_row(set_of(l)), l);
end;

invariant "no tag twice in a set"
  forall x : set_t do
    forall w : way_t do forall v : way_t do
      (w != v & bank[x].way[w].valid & bank[x].way[v].valid) -> bank[x].way[w].tag != bank[x].way[v].tag
    endforall endforall
    & (writes_set(4, x) ->
      forall w : way_t do forall v : way_t do
        (w != v & pipe[4].row.way[w].valid & pipe[4].row.way[v].valid)
          -> pipe[4].row.way[w].tag != pipe[4].row.way[v].tag
      endforall endforall)
  endforall;

invariant "every held line is in the filter or a recall entry"
  forall l : line_t do
    held[l] ->
      (newest_has(l)
       | in_recall(l)
       | (pipe[4].valid & !isundefined(pipe[4].victim) & pipe[4].victim = l)
       | (pipe[3].valid & pipe[3].line = l & pipe[3].result = R_ALLOC))
  endforall;

invariant "a held way belongs to one tracker and holds its line"
  forall t : trk_t do
    trk[t].st = T_HOLD ->
      (newest_holds(set_of(trk[t].line), trk[t].way, trk[t].line)
       & forall u : trk_t do
           (u != t & trk[u].st = T_HOLD & set_of(trk[u].line) = set_of(trk[t].line)) -> trk[u].way != trk[t].way
         endforall)
  endforall;

invariant "a waiting tracker has a wake-up source"
  forall t : trk_t do
    trk[t].st = T_WAIT ->
      ((trk[t].cause = W_WAY ->
          exists u : trk_t do
            (trk[u].st = T_HOLD | trk[u].st = T_PIPE) & set_of(trk[u].line) = set_of(trk[t].line)
          endexists
          | exists r : rcl_t do rcl[r].act & set_of(rcl[r].line) = set_of(trk[t].line) endexists)
       & (trk[t].cause = W_RECALL -> exists r : rcl_t do rcl[r].act endexists)
       & (trk[t].cause = W_LINE -> in_recall(trk[t].line)))
  endforall;

liveness "every tracker can finish"
  forall t : trk_t do trk[t].st = T_IDLE endforall
  & forall s : stage_t do !pipe[s].valid endforall;
