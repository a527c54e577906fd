-- SIZES

const
  LINE_COUNT: 5;       -- all in one set
  WAY_COUNT: 2;
  REQ_TRK_COUNT: 3;
  VIC_TRK_COUNT: 2;

type
  Line: scalarset(LINE_COUNT);
  Way: 0 .. WAY_COUNT - 1;
  WaySel: -1 .. WAY_COUNT - 1;
  ReqTrk: scalarset(REQ_TRK_COUNT);
  VicTrk: scalarset(VIC_TRK_COUNT);

  -- a request tracker or a victim tracker
  TrkId: record
    victim: boolean;
    req: ReqTrk;
    vic: VicTrk;
  end;

  VicSel: record
    valid: boolean;
    vic: VicTrk;
  end;

  Entry: record
    valid: boolean;
    tag: Line;
  end;
  Row: array [Way] of Entry;
  Mask: array [Way] of boolean;

  WayWrite: record
    valid: boolean;
    way: Way;
    entry: Entry;
    claim: boolean;
  end;

  Bounce: enum { B_NONE, B_NO_VICTIM, B_SET_BUSY, B_VICTIM_MATCH };

  NewVictim: record
    valid: boolean;
    vic: VicTrk;
    line: Line;
  end;

  Stage: record
    valid: boolean;
    trk: ReqTrk;
    alloc: boolean;      -- a miss allocates (ReadShared type), else ReadOnce
    line: Line;
    row: Row;            -- D1 to D3
    mask: Mask;          -- D2 and D3
    held: boolean;       -- D2 and D3, another tracker heads the set queue
    own: boolean;        -- D2 and D3, the op's tracker waits in the set queue
    joined: boolean;     -- D2 and D3, an op in the window joined the set queue
    write: WayWrite;     -- D4
    bounce: Bounce;      -- D4
    victim: NewVictim;   -- D4
  end;

  -- T_HOLD: bounced for want of a way or a victim tracker, in the set queue
  -- T_REL: done, its released way not yet announced
  TrkState: enum { T_FREE, T_WAIT, T_PEND, T_PIPE, T_HOLD, T_LOCK, T_REL };
  Tracker: record
    state: TrkState;
    alloc: boolean;
    line: Line;
    way: WaySel;         -- locked way, -1 for a ReadOnce miss
    pred: TrkId;         -- waits for this tracker or victim to release the line
    queued: boolean;     -- in the set queue
    chained: boolean;    -- has a predecessor in the set queue
    qpred: ReqTrk;
    released: boolean;   -- a way or a victim tracker freed since the last issue
    gained: boolean;     -- became the head since the last issue
  end;

  Victim: record
    live: boolean;
    line: Line;
  end;

var
  ram: Row;
  hist: array [1 .. 2] of WayWrite;      -- ways written one and two cycles ago
  hist_join: array [1 .. 2] of boolean;  -- set queue joins one and two cycles ago
  d1: Stage;
  d2: Stage;
  d3: Stage;
  d4: Stage;
  trk: array [ReqTrk] of Tracker;
  vic: array [VicTrk] of Victim;
  present: array [Line] of boolean;      -- ghost directory, advanced at D3

-- ENTRY HELPERS

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_write(var w: WayWrite);
begin
  undefine w;
  w.valid := false;
end;

procedure patch(var row: Row; var mask: Mask; w: WayWrite);
begin
  if w.valid then
    row[w.way] := w.entry;
    if w.claim then
      mask[w.way] := true;
    end;
  end;
end;

function find_way(row: Row; l: Line): WaySel;
begin
  for w: Way do
    if row[w].valid then
      if row[w].tag = l then
        return w;
      end;
    end;
  end;
  return -1;
end;

function row_is_true(row: Row): boolean;
var
  w: WaySel;
begin
  for l: Line do
    w := find_way(row, l);
    if (w >= 0) != present[l] then
      return false;
    end;
    if w >= 0 then
      for x: Way do
        if x != w & row[x].valid then
          if row[x].tag = l then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- SET QUEUE

function is_head(t: ReqTrk): boolean;
begin
  if trk[t].queued then
    return !trk[t].chained;
  end;
  return false;
end;

function other_head(t: ReqTrk): boolean;
begin
  for u: ReqTrk do
    if u != t & is_head(u) then
      return true;
    end;
  end;
  return false;
end;

-- The op in D4 joins the set queue on a bounce for want of a way or a victim
-- tracker, unless its tracker waits there already.
function d4_joins(): boolean;
begin
  if d4.valid then
    if d4.bounce = B_SET_BUSY | d4.bounce = B_NO_VICTIM then
      return !trk[d4.trk].queued;
    end;
  end;
  return false;
end;

function queue_empty(): boolean;
begin
  for u: ReqTrk do
    if trk[u].queued then
      return false;
    end;
  end;
  return true;
end;

procedure release();
begin
  for u: ReqTrk do
    if trk[u].queued then
      trk[u].released := true;
    end;
  end;
end;

procedure leave_queue(t: ReqTrk);
begin
  trk[t].queued := false;
  undefine trk[t].chained;
  undefine trk[t].qpred;
  undefine trk[t].released;
  undefine trk[t].gained;
  for u: ReqTrk do
    if trk[u].queued then
      if trk[u].chained then
        if trk[u].qpred = t then
          trk[u].chained := false;
          undefine trk[u].qpred;
          trk[u].gained := true;
        end;
      end;
    end;
  end;
end;

procedure join_queue(t: ReqTrk);
begin
  trk[t].chained := false;
  undefine trk[t].qpred;
  for u: ReqTrk do
    if trk[u].queued then
      if !exists x: ReqTrk do
           trk[x].queued & trk[x].chained & trk[x].qpred = u
         end then
        if trk[t].chained then
          error "set queue has two tails";
        end;
        trk[t].chained := true;
        trk[t].qpred := u;
      end;
    end;
  end;
  trk[t].queued := true;
  trk[t].released := false;
  trk[t].gained := !trk[t].chained;
end;

-- D3 RESOLVE

function victim_match(l: Line): boolean;
begin
  for v: VicTrk do
    if vic[v].live then
      if vic[v].line = l then
        return true;
      end;
    end;
  end;
  if d4.valid then
    if d4.victim.valid then
      if d4.victim.line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function free_victim(): VicSel;
var
  taken: boolean;
  r: VicSel;
begin
  for v: VicTrk do
    taken := vic[v].live;
    if d4.valid then
      if d4.victim.valid then
        if d4.victim.vic = v then
          taken := true;
        end;
      end;
    end;
    if !taken then
      r.valid := true;
      r.vic := v;
      return r;
    end;
  end;
  undefine r;
  r.valid := false;
  return r;
end;

procedure resolve(var out: Stage);
var
  row: Row;
  mask: Mask;
  w: WaySel;
  v: VicSel;
  l: Line;
  joined: boolean;
begin
  clear_stage(out);
  if !d3.valid then
    return;
  end;
  row := d3.row;
  mask := d3.mask;
  if d4.valid then
    patch(row, mask, d4.write);
  end;
  joined := d3.joined | d4_joins();
  if !row_is_true(row) then
    error "D3 sees a stale or corrupt row";
  end;

  l := d3.line;
  out.valid := true;
  out.trk := d3.trk;
  out.alloc := d3.alloc;
  out.held := d3.held;
  out.line := l;
  out.bounce := B_NONE;
  out.write.valid := false;
  out.victim.valid := false;
  w := find_way(row, l);

  if victim_match(l) then
    out.bounce := B_VICTIM_MATCH;
    return;
  end;

  -- A ReadOnce miss takes no way and is never held back.
  if w < 0 & !d3.alloc then
    return;
  end;

  if d3.held | (joined & !d3.own) then
    out.bounce := B_SET_BUSY;
    return;
  end;

  if w < 0 then
    for x: Way do
      if w < 0 & !row[x].valid then
        w := x;
      end;
    end;
    if w < 0 then
      for x: Way do
        if w < 0 & !mask[x] & !victim_match(row[x].tag) then
          w := x;
        end;
      end;
      if w < 0 then
        out.bounce := B_SET_BUSY;
        return;
      end;
      v := free_victim();
      if !v.valid then
        out.bounce := B_NO_VICTIM;
        return;
      end;
      out.victim.valid := true;
      out.victim.vic := v.vic;
      out.victim.line := row[w].tag;
      present[row[w].tag] := false;
    end;
    row[w].valid := true;
    row[w].tag := l;
    present[l] := true;
  end;
  out.write.valid := true;
  out.write.way := w;
  out.write.entry := row[w];
  out.write.claim := true;
end;

-- D4 COMMIT

function waits_for(t: ReqTrk; holder: TrkId): boolean;
begin
  if trk[t].pred.victim != holder.victim then
    return false;
  elsif holder.victim then
    return trk[t].pred.vic = holder.vic;
  else
    return trk[t].pred.req = holder.req;
  end;
end;

-- A tracker in the set queue goes back to it, because only the head may
-- replay. A ReadOnce behind the head whose entry a victim took would otherwise
-- leave from the middle without a way and make its successor a second head.
procedure wake(holder: TrkId; l: Line);
begin
  for t: ReqTrk do
    if trk[t].state = T_WAIT then
      if trk[t].line = l & waits_for(t, holder) then
        if trk[t].queued then
          trk[t].state := T_HOLD;
        else
          trk[t].state := T_PEND;
        end;
        undefine trk[t].pred;
      end;
    end;
  end;
end;

function live_victim_on(l: Line): VicSel;
var
  r: VicSel;
begin
  for v: VicTrk do
    if vic[v].live then
      if vic[v].line = l then
        r.valid := true;
        r.vic := v;
        return r;
      end;
    end;
  end;
  undefine r;
  r.valid := false;
  return r;
end;

procedure wait_for_victim(t: ReqTrk; v: VicTrk);
begin
  trk[t].state := T_WAIT;
  undefine trk[t].pred;
  trk[t].pred.victim := true;
  trk[t].pred.vic := v;
end;

procedure wait_for_tracker(t: ReqTrk; u: ReqTrk);
begin
  trk[t].state := T_WAIT;
  undefine trk[t].pred;
  trk[t].pred.victim := false;
  trk[t].pred.req := u;
end;

procedure commit();
var
  t: ReqTrk;
  v: VicSel;
begin
  if !d4.valid then
    return;
  end;
  if d4.write.valid then
    ram[d4.write.way] := d4.write.entry;
  end;

  t := d4.trk;
  if trk[t].state != T_PIPE then
    error "lookup result for a tracker with no op in the pipeline";
  end;
  if d4.bounce = B_NONE then
    if d4.write.valid then
      if trk[t].queued then
        if trk[t].chained then
          error "a lookup behind the head of the set queue takes a way";
        end;
      elsif !queue_empty() then
        error "a lookup takes a way while the set queue waits";
      end;
      for u: ReqTrk do
        if trk[u].state = T_LOCK then
          if trk[u].way = d4.write.way then
            error "way locked by two trackers";
          end;
        end;
      end;
      trk[t].way := d4.write.way;
    else
      trk[t].way := -1;
    end;
    trk[t].state := T_LOCK;
    if trk[t].queued then
      leave_queue(t);
    end;
  elsif d4.bounce = B_VICTIM_MATCH then
    v := live_victim_on(d4.line);
    if v.valid then
      wait_for_victim(t, v.vic);
    else
      trk[t].state := T_PEND;
    end;
  else
    -- The victim tracker reservation is left out because only the head, or a
    -- lookup that finds the queue empty, can wait for a victim tracker.
    if d4.bounce = B_NO_VICTIM then
      if trk[t].queued then
        if trk[t].chained then
          error "a lookup behind the head waits for a victim tracker";
        end;
      elsif !queue_empty() then
        error "a lookup outside the set queue waits for a victim tracker";
      end;
    end;
    if !trk[t].queued then
      join_queue(t);
    end;
    trk[t].state := T_HOLD;
  end;

  -- A victim goes ahead of any tracker on its line that has still to look up.
  if d4.victim.valid then
    alias nv: d4.victim do
      vic[nv.vic].live := true;
      vic[nv.vic].line := nv.line;
      for u: ReqTrk do
        if trk[u].state = T_PEND | trk[u].state = T_HOLD then
          if trk[u].line = nv.line then
            wait_for_victim(u, nv.vic);
          end;
        end;
      end;
    end;
  end;
end;

-- CLOCK

procedure clock(issue: boolean; t: ReqTrk);
var
  n1: Stage;
  n2: Stage;
  n3: Stage;
  n4: Stage;
  joins: boolean;
begin
  -- D3 resolve
  resolve(n4);

  -- D2 patch, oldest first so that the youngest write wins
  joins := d4_joins();
  clear_stage(n3);
  if d2.valid then
    n3 := d2;
    patch(n3.row, n3.mask, hist[2]);
    patch(n3.row, n3.mask, hist[1]);
    if d4.valid then
      patch(n3.row, n3.mask, d4.write);
    end;
    n3.joined := hist_join[2] | hist_join[1] | joins;
  end;

  -- D1 busy-way mask and set queue query from the tracker registers
  clear_stage(n2);
  if d1.valid then
    n2 := d1;
    for w: Way do
      n2.mask[w] := false;
    end;
    for u: ReqTrk do
      if trk[u].state = T_LOCK & trk[u].way >= 0 then
        n2.mask[trk[u].way] := true;
      end;
    end;
    n2.held := other_head(n2.trk);
    n2.own := trk[n2.trk].queued;
  end;

  -- D0 issue, the RAM read sees the row before this cycle's write
  clear_stage(n1);
  if issue then
    n1.valid := true;
    n1.trk := t;
    n1.alloc := trk[t].alloc;
    n1.line := trk[t].line;
    n1.row := ram;
    trk[t].state := T_PIPE;
    if trk[t].queued then
      trk[t].released := false;
      trk[t].gained := false;
    end;
  end;

  -- D4 commit
  commit();

  hist[2] := hist[1];
  hist_join[2] := hist_join[1];
  if d4.valid then
    hist[1] := d4.write;
  else
    clear_write(hist[1]);
  end;
  hist_join[1] := joins;
  d4 := n4;
  d3 := n3;
  d2 := n2;
  d1 := n1;

  -- Drop window entries that no op in D1 or D2 will use, so that states
  -- differing only in dead history merge.
  if !d2.valid then
    clear_write(hist[2]);
    hist_join[2] := false;
    if !d1.valid then
      clear_write(hist[1]);
      hist_join[1] := false;
    end;
  end;
end;

rule "clock, bubble"
  true
==>
var
  t: ReqTrk;
begin
  clock(false, t);
end;

-- Only the head of the set queue replays, once it has become the head or a
-- way or victim tracker has freed since its last issue.
ruleset t: ReqTrk do
  rule "clock, tracker lookup"
    trk[t].state = T_PEND
    | (trk[t].state = T_HOLD & is_head(t) & (trk[t].released | trk[t].gained))
  ==>
  begin
    clock(true, t);
  end;
end;

-- ADMISSION, TRACKERS AND VICTIMS

ruleset t: ReqTrk; l: Line; alloc: boolean do
  rule "request admitted"
    trk[t].state = T_FREE
  ==>
  var
    v: VicSel;
  begin
    undefine trk[t];
    trk[t].alloc := alloc;
    trk[t].line := l;
    trk[t].queued := false;
    trk[t].state := T_PEND;
    v := live_victim_on(l);
    if v.valid then
      wait_for_victim(t, v.vic);
    end;
    for u: ReqTrk do
      if u != t & trk[u].state != T_FREE & trk[u].state != T_REL then
        if trk[u].line = l then
          if !exists x: ReqTrk do
               x != t & trk[x].state = T_WAIT & trk[x].line = l
               & !trk[x].pred.victim & trk[x].pred.req = u
             end then
            wait_for_tracker(t, u);
          end;
        end;
      end;
    end;
  end;
end;

ruleset t: ReqTrk do
  rule "tracker completes"
    trk[t].state = T_LOCK
  ==>
  var
    me: TrkId;
  begin
    undefine me;
    me.victim := false;
    me.req := t;
    wake(me, trk[t].line);
    if trk[t].way >= 0 then
      undefine trk[t];
      trk[t].state := T_REL;
    else
      undefine trk[t];
      trk[t].state := T_FREE;
    end;
    trk[t].queued := false;
  end;
end;

-- A tracker stays taken until the queue has seen its release, which can
-- come any number of steps after the way is free.
ruleset t: ReqTrk do
  rule "release announced"
    trk[t].state = T_REL
  ==>
  begin
    release();
    trk[t].state := T_FREE;
  end;
end;

ruleset v: VicTrk do
  rule "victim completes"
    vic[v].live
  ==>
  var
    me: TrkId;
  begin
    release();
    undefine me;
    me.victim := true;
    me.vic := v;
    wake(me, vic[v].line);
    undefine vic[v];
    vic[v].live := false;
  end;
end;

-- START

startstate
  for w: Way do
    undefine ram[w];
    ram[w].valid := false;
  end;
  clear_write(hist[1]);
  clear_write(hist[2]);
  hist_join[1] := false;
  hist_join[2] := false;
  clear_stage(d1);
  clear_stage(d2);
  clear_stage(d3);
  clear_stage(d4);
  for t: ReqTrk do
    undefine trk[t];
    trk[t].state := T_FREE;
    trk[t].queued := false;
  end;
  for v: VicTrk do
    undefine vic[v];
    vic[v].live := false;
  end;
  for l: Line do
    present[l] := false;
  end;
end;

-- INVARIANTS

invariant "no line locked by two trackers"
  forall t: ReqTrk do
    forall u: ReqTrk do
      (t != u & trk[t].state = T_LOCK & trk[u].state = T_LOCK) -> trk[t].line != trk[u].line
    end
  end;

invariant "victim line never matches a locked tracker"
  forall v: VicTrk do
    forall t: ReqTrk do
      (vic[v].live & trk[t].state = T_LOCK) -> vic[v].line != trk[t].line
    end
  end;

invariant "a locked way holds its line"
  forall t: ReqTrk do
    (trk[t].state = T_LOCK & trk[t].way >= 0) -> present[trk[t].line]
  end;

invariant "one live victim per line"
  forall v: VicTrk do
    forall x: VicTrk do
      (v != x & vic[v].live & vic[x].live) -> vic[v].line != vic[x].line
    end
  end;

invariant "set queue has at most one head"
  forall t: ReqTrk do
    forall u: ReqTrk do
      (t != u & is_head(t)) -> !is_head(u)
    end
  end;

invariant "set queue links only waiting trackers, one behind each"
  forall t: ReqTrk do
    (trk[t].queued & trk[t].chained) ->
      (trk[trk[t].qpred].queued
       & forall u: ReqTrk do
           (u != t & trk[u].queued & trk[u].chained) -> trk[u].qpred != trk[t].qpred
         end)
  end;

invariant "a tracker held for a way waits in the set queue"
  forall t: ReqTrk do
    trk[t].state = T_HOLD -> trk[t].queued
  end;

liveness "set queue empties"
  forall t: ReqTrk do
    !trk[t].queued
  end;

liveness "requests drain"
  forall t: ReqTrk do
    trk[t].state = T_FREE
  end;

-- COVERS

cover "two lookups in the set queue"
  exists t: ReqTrk do
    trk[t].queued & trk[t].chained
  end;

cover "hit held behind the head"
  d4.valid & d4.bounce = B_SET_BUSY & find_way(ram, d4.line) >= 0;

cover "head bounced for want of a victim tracker"
  d4.valid & d4.bounce = B_NO_VICTIM & is_head(d4.trk);

cover "head bounced on a full set"
  d4.valid & d4.bounce = B_SET_BUSY & is_head(d4.trk);

cover "lookup held by a join in the window"
  d3.valid & !d3.held & !d3.own & d3.joined;

cover "join as head after the head left in the window"
  d4.valid & d4.bounce = B_SET_BUSY & d4.held & d4_joins() & queue_empty();

cover "release while the head's lookup is in flight"
  exists t: ReqTrk do
    trk[t].state = T_PIPE & is_head(t) & trk[t].released
  end;

cover "ReadOnce leaves the queue without a way"
  d4.valid & d4.bounce = B_NONE & !d4.write.valid & trk[d4.trk].queued;
