-- SIZES

const
  AGENT_COUNT: 3;
  LINE_COUNT: 3;       -- all in one set
  WAY_COUNT: 2;
  REQ_TRK_COUNT: 2;
  VIC_TRK_COUNT: 2;
  ONE_REQUEST: true;   -- an agent has one request outstanding at a time
  ONE_ATOMIC: true;    -- one atomic or WriteStash outstanding at a time
  ATOMICS: true;       -- agents send atomics
  STASH: true;         -- the I/O agent sends WriteStash, one at a time
  DRAIN_CHECK: true;   -- false leaves the liveness pass nothing to prove
  COARSE: true;        -- the overflow mode bit changes at any step
  COARSE_ONLY: false;  -- the mode bit stays at coarse
  UNIQUE: true;        -- agents send ReadUnique
  GROUP_COUNT: 2;
  GROUP_SIZE: 2;       -- agents fill the groups in order, the last one partly

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Way: 0 .. WAY_COUNT - 1;
  WaySel: -1 .. WAY_COUNT - 1;
  ReqTrk: scalarset(REQ_TRK_COUNT);
  VicTrk: scalarset(VIC_TRK_COUNT);
  Count: 1 .. AGENT_COUNT;
  Group: 0 .. GROUP_COUNT - 1;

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

  -- One pointer slot, so the second sharer turns the entry to counted or
  -- coarse mode. A stash-offered entry names its target in ptr.
  EntryState: enum { E_INV, E_PTR, E_CNT, E_COARSE, E_HOME, E_STASH };
  Groups: array [Group] of boolean;
  Entry: record
    state: EntryState;
    tag: Line;
    ptr: Agent;
    count: Count;
    groups: Groups;      -- coarse only
  end;
  Row: array [Way] of Entry;
  Mask: array [Way] of boolean;
  Sharers: array [Agent] of boolean;

  WayWrite: record
    valid: boolean;
    way: Way;
    entry: Entry;
    claim: boolean;      -- a lookup result locks the way for its tracker
  end;

  Bounce: enum { B_NONE, B_NO_VICTIM, B_SET_BUSY, B_VICTIM_MATCH };
  OpKind: enum { K_LOOKUP, K_EVICT, K_REPLACE, K_PASS };

  NewVictim: record
    valid: boolean;
    vic: VicTrk;
    line: Line;
    sharers: Sharers;
    home: boolean;
  end;

  Stage: record
    valid: boolean;
    kind: OpKind;
    trk: ReqTrk;         -- lookup and pass
    atomic: boolean;
    unique: boolean;     -- ReadUnique lookup
    stash: boolean;      -- WriteStash lookup
    confirm: boolean;    -- pass, else the free pass
    line: Line;
    agent: Agent;
    row: Row;            -- D1 to D3
    mask: Mask;          -- D2 and D3
    write: WayWrite;     -- D4
    bounce: Bounce;      -- D4
    victim: NewVictim;   -- D4
    dropped: Sharers;    -- D4, sharers an atomic, ReadUnique or WriteStash invalidates
    fill: boolean;       -- D4, the atomic must fill the home buffer
  end;

  TrkState: enum { T_FREE, T_WAIT, T_PEND, T_PIPE, T_LOCK };

  -- A WriteStash after its lookup: invalidations outstanding, confirm or
  -- free pass in the pipeline, or merged into the home buffer line.
  StashPhase: enum { S_INVAL, S_CONFIRM, S_FREE, S_HOME };
  Tracker: record
    state: TrkState;
    atomic: boolean;
    unique: boolean;
    stash: boolean;      -- WriteStash from the I/O agent, agent is its target
    phase: StashPhase;
    line: Line;
    agent: Agent;
    way: Way;
    pred: TrkId;         -- waits for this tracker or victim to release the line
    sharers: Sharers;    -- invalidated by an atomic or ReadUnique
    fill: boolean;       -- an atomic that still has to fill its line
  end;

  Victim: record
    live: boolean;
    line: Line;
    sharers: Sharers;
    home: boolean;       -- writes a home buffer line back
  end;

  -- A_STASH: accepted a stash, holds nothing until the confirm pass is done
  AgentState: enum { A_NONE, A_REQ, A_HELD, A_EVICT, A_STASH };

  -- kind and groups only for an entry that is neither home owned nor
  -- stash offered
  Truth: record
    present: boolean;
    home: boolean;
    stash: boolean;
    target: Agent;
    sharers: Sharers;
    kind: EntryState;
    groups: Groups;
  end;

  ReqKind: enum { RQ_READ, RQ_UNIQUE, RQ_ATOMIC };

var
  ram: Row;
  hist: array [1 .. 2] of WayWrite;   -- ways written one and two cycles ago
  d1: Stage;
  d2: Stage;
  d3: Stage;
  d4: Stage;
  trk: array [ReqTrk] of Tracker;
  vic: array [VicTrk] of Victim;
  agent: array [Line] of array [Agent] of AgentState;
  truth: array [Line] of Truth;
  resident: array [Line] of boolean;    -- line in the home buffer, which holds one
  group: array [Agent] of Group;        -- fixed at start

-- ENTRY HELPERS

procedure clear_entry(var e: Entry);
begin
  undefine e;
  e.state := E_INV;
end;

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
    if row[w].state != E_INV then
      if row[w].tag = l then
        return w;
      end;
    end;
  end;
  return -1;
end;

function sharer_count(s: Sharers): 0 .. AGENT_COUNT;
var
  n: 0 .. AGENT_COUNT;
begin
  n := 0;
  for a: Agent do
    if s[a] then
      n := n + 1;
    end;
  end;
  return n;
end;

function is_sharer_entry(s: EntryState): boolean;
begin
  return s = E_PTR | s = E_CNT | s = E_COARSE;
end;

-- The row seen in D3 must hold every line of the set exactly as the
-- sequential truth does, with no line in two ways.
function row_is_true(row: Row): boolean;
var
  w: WaySel;
begin
  for l: Line do
    w := find_way(row, l);
    if w < 0 then
      if truth[l].present then
        return false;
      end;
    else
      if !truth[l].present then
        return false;
      end;
      for x: Way do
        if x != w & row[x].state != E_INV then
          if row[x].tag = l then
            return false;
          end;
        end;
      end;
      if (row[w].state = E_HOME) != truth[l].home then
        return false;
      end;
      if (row[w].state = E_STASH) != truth[l].stash then
        return false;
      end;
      if truth[l].stash then
        if row[w].ptr != truth[l].target then
          return false;
        end;
      end;
      if is_sharer_entry(row[w].state) then
        if row[w].state != truth[l].kind then
          return false;
        end;
      end;
      if row[w].state = E_PTR then
        if sharer_count(truth[l].sharers) != 1 | !truth[l].sharers[row[w].ptr] then
          return false;
        end;
      elsif row[w].state = E_CNT | row[w].state = E_COARSE then
        if row[w].count != sharer_count(truth[l].sharers) then
          return false;
        end;
      end;
      if row[w].state = E_COARSE then
        for g: Group do
          if row[w].groups[g] != truth[l].groups[g] then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- SHARER ENCODER

-- A full pointer entry overflows to the kind that the mode bit selects in
-- this D3. Counted and coarse entries have no membership, so an add always
-- counts.
procedure add_sharer(var e: Entry; a: Agent; coarse: boolean);
begin
  if e.state = E_PTR then
    if e.ptr != a then
      if coarse then
        for g: Group do
          e.groups[g] := g = group[e.ptr] | g = group[a];
        end;
        e.state := E_COARSE;
      else
        e.state := E_CNT;
      end;
      undefine e.ptr;
      e.count := 2;
    end;
  else
    if e.count = AGENT_COUNT then
      error "sharer count overflow";
    end;
    e.count := e.count + 1;
    if e.state = E_COARSE then
      e.groups[group[a]] := true;
    end;
  end;
end;

procedure remove_sharer(var e: Entry; a: Agent);
begin
  if e.state = E_HOME then
    return;
  end;
  if e.state = E_PTR then
    if e.ptr = a then
      clear_entry(e);
    end;
  else
    if e.count = 1 then
      clear_entry(e);
    else
      e.count := e.count - 1;
    end;
  end;
end;

procedure truth_absent(l: Line);
begin
  undefine truth[l];
  truth[l].present := false;
  truth[l].home := false;
  truth[l].stash := false;
end;

-- The sequential directory takes its sharer rules from the holder set, not
-- from the entry that the pipeline builds.
procedure truth_add(l: Line; a: Agent; coarse: boolean);
begin
  if truth[l].kind = E_PTR & !truth[l].sharers[a] then
    if coarse then
      truth[l].kind := E_COARSE;
      for g: Group do
        truth[l].groups[g] := false;
      end;
      for b: Agent do
        if truth[l].sharers[b] then
          truth[l].groups[group[b]] := true;
        end;
      end;
    else
      truth[l].kind := E_CNT;
    end;
  end;
  if truth[l].kind = E_COARSE then
    truth[l].groups[group[a]] := true;
  end;
  truth[l].sharers[a] := true;
end;

-- every invalidation ends in pointer mode with one owner
procedure truth_owner(l: Line; a: Agent);
begin
  truth[l].kind := E_PTR;
  undefine truth[l].groups;
  for b: Agent do
    truth[l].sharers[b] := b = a;
  end;
end;

procedure truth_no_sharers(l: Line);
begin
  undefine truth[l].kind;
  undefine truth[l].groups;
  for b: Agent do
    truth[l].sharers[b] := false;
  end;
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

function victim_usable(v: VicTrk): boolean;
begin
  if vic[v].live then
    return false;
  end;
  if d4.valid then
    if d4.victim.valid then
      return d4.victim.vic != v;
    end;
  end;
  return true;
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

-- Takes the D3 register, patched with the op one stage ahead, and builds the
-- next D4 register. The truth advances here, in issue order.
procedure resolve(var out: Stage; coarse: boolean);
var
  row: Row;
  mask: Mask;
  w: WaySel;
  v: VicSel;
  l: Line;
  a: Agent;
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
  if !row_is_true(row) then
    error "D3 sees a stale or corrupt row";
  end;

  l := d3.line;
  out.valid := true;
  out.kind := d3.kind;
  out.line := l;
  out.bounce := B_NONE;
  out.write.valid := false;
  out.victim.valid := false;
  w := find_way(row, l);

  -- A replacement takes the line out through a victim tracker. A line that
  -- is no longer home owned, is held, or finds no victim tracker stays, and
  -- the engine tries again.
  if d3.kind = K_REPLACE then
    if w < 0 | victim_match(l) then
      out.bounce := B_VICTIM_MATCH;
      return;
    end;
    if row[w].state != E_HOME | mask[w] then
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
    out.victim.line := l;
    for b: Agent do
      out.victim.sharers[b] := false;
    end;
    out.victim.home := true;
    clear_entry(row[w]);
    out.write.valid := true;
    out.write.way := w;
    out.write.entry := row[w];
    out.write.claim := false;
    truth_absent(l);
    return;
  end;

  a := d3.agent;
  out.agent := a;

  -- The stash passes find the offered entry under their own lock and turn
  -- it into owner a, which is a one-pointer entry here, or free it.
  if d3.kind = K_PASS then
    out.trk := d3.trk;
    out.confirm := d3.confirm;
    if w < 0 | victim_match(l) then
      error "stash pass finds no stash-offered entry";
    end;
    if row[w].state != E_STASH | row[w].ptr != a then
      error "stash pass finds no stash-offered entry";
    end;
    if d3.confirm then
      row[w].state := E_PTR;
      truth[l].stash := false;
      undefine truth[l].target;
      truth_owner(l, a);
    else
      clear_entry(row[w]);
      truth_absent(l);
    end;
    out.write.valid := true;
    out.write.way := w;
    out.write.entry := row[w];
    out.write.claim := true;
    return;
  end;

  if d3.kind = K_LOOKUP then
    out.trk := d3.trk;
    out.atomic := d3.atomic;
    out.unique := d3.unique;
    out.stash := d3.stash;
    out.fill := false;
    for b: Agent do
      out.dropped[b] := false;
    end;
  end;

  -- Evicts never bounce. On a victim match or a miss they change nothing,
  -- and on a stash-offered entry they change nothing either.
  if d3.kind = K_EVICT then
    if w >= 0 & !victim_match(l) & row[w].state != E_HOME & row[w].state != E_STASH then
      remove_sharer(row[w], a);
      out.write.valid := true;
      out.write.way := w;
      out.write.entry := row[w];
      out.write.claim := false;
      truth[l].sharers[a] := false;
      if sharer_count(truth[l].sharers) = 0 then
        truth_absent(l);
      end;
    end;
    return;
  end;

  if victim_match(l) then
    out.bounce := B_VICTIM_MATCH;
    return;
  end;

  if w >= 0 then
    if row[w].state = E_STASH then
      error "lookup finds a stash-offered entry";
    end;
  end;

  if w >= 0 then
    if d3.stash then
      if row[w].state = E_HOME then
        if !resident[l] then
          error "WriteStash merges into a line not in the home buffer";
        end;
      else
        out.dropped := truth[l].sharers;
        undefine row[w];
        row[w].state := E_STASH;
        row[w].tag := l;
        row[w].ptr := a;
        truth[l].stash := true;
        truth[l].target := a;
        truth_no_sharers(l);
      end;
    elsif d3.atomic then
      if row[w].state = E_HOME then
        if !resident[l] then
          error "atomic binds to a line not in the home buffer";
        end;
      else
        out.fill := true;
        out.dropped := truth[l].sharers;
        undefine row[w];
        row[w].state := E_HOME;
        row[w].tag := l;
        truth[l].home := true;
        truth_no_sharers(l);
      end;
    elsif row[w].state = E_HOME then
      -- recall
      if !resident[l] then
        error "recall of a line not in the home buffer";
      end;
      resident[l] := false;
      undefine row[w];
      row[w].state := E_PTR;
      row[w].tag := l;
      row[w].ptr := a;
      truth[l].home := false;
      truth_owner(l, a);
    elsif d3.unique then
      -- set owner, from any sharer entry
      out.dropped := truth[l].sharers;
      undefine row[w];
      row[w].state := E_PTR;
      row[w].tag := l;
      row[w].ptr := a;
      truth_owner(l, a);
    else
      add_sharer(row[w], a, coarse);
      truth_add(l, a, coarse);
    end;
  else
    for x: Way do
      if w < 0 & row[x].state = E_INV then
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
      if row[w].state = E_STASH then
        error "victim of a stash-offered entry";
      end;
      out.victim.valid := true;
      out.victim.vic := v.vic;
      out.victim.line := row[w].tag;
      out.victim.sharers := truth[row[w].tag].sharers;
      out.victim.home := truth[row[w].tag].home;
      truth_absent(row[w].tag);
    end;
    undefine row[w];
    row[w].tag := l;
    truth[l].present := true;
    truth[l].home := d3.atomic;
    truth[l].stash := d3.stash;
    if d3.atomic | d3.stash then
      truth_no_sharers(l);
    else
      truth_owner(l, a);
    end;
    if d3.atomic then
      out.fill := true;
      row[w].state := E_HOME;
    elsif d3.stash then
      row[w].state := E_STASH;
      row[w].ptr := a;
      truth[l].target := a;
    else
      row[w].state := E_PTR;
      row[w].ptr := a;
    end;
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

procedure wake(holder: TrkId; l: Line);
begin
  for t: ReqTrk do
    if trk[t].state = T_WAIT then
      if trk[t].line = l & waits_for(t, holder) then
        trk[t].state := T_PEND;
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
  me: TrkId;
begin
  if !d4.valid then
    return;
  end;
  if d4.write.valid then
    ram[d4.write.way] := d4.write.entry;
  end;

  if d4.kind = K_REPLACE then
    -- a refused replacement is tried again by the engine
  elsif d4.kind = K_EVICT then
    if agent[d4.line][d4.agent] != A_EVICT then
      error "Comp for an Evict that is not outstanding";
    end;
    agent[d4.line][d4.agent] := A_NONE;
  elsif d4.kind = K_PASS then
    t := d4.trk;
    if trk[t].state != T_LOCK | !trk[t].stash then
      error "stash pass result for a tracker without a stash";
    end;
    if d4.confirm != (trk[t].phase = S_CONFIRM) | trk[t].phase = S_INVAL then
      error "stash pass result out of order";
    end;
    if d4.confirm then
      if agent[d4.line][d4.agent] != A_STASH then
        error "confirmed stash without an accepting target";
      end;
      agent[d4.line][d4.agent] := A_HELD;
    end;
    undefine me;
    me.victim := false;
    me.req := t;
    wake(me, d4.line);
    undefine trk[t];
    trk[t].state := T_FREE;
  else
    t := d4.trk;
    if trk[t].state != T_PIPE then
      error "lookup result for a tracker with no op in the pipeline";
    end;
    if d4.bounce = B_NONE then
      trk[t].state := T_LOCK;
      trk[t].way := d4.write.way;
      trk[t].sharers := d4.dropped;
      trk[t].fill := d4.fill;
      if trk[t].stash then
        if d4.write.entry.state = E_HOME then
          trk[t].phase := S_HOME;
        else
          trk[t].phase := S_INVAL;
        end;
      end;
    else
      v := live_victim_on(d4.line);
      if d4.bounce = B_VICTIM_MATCH & v.valid then
        wait_for_victim(t, v.vic);
      else
        trk[t].state := T_PEND;
      end;
    end;
  end;

  -- A victim goes ahead of any tracker on its line that has still to look up.
  if d4.victim.valid then
    alias nv: d4.victim do
      vic[nv.vic].live := true;
      vic[nv.vic].line := nv.line;
      vic[nv.vic].sharers := nv.sharers;
      vic[nv.vic].home := nv.home;
      for u: ReqTrk do
        if trk[u].state = T_PEND then
          if trk[u].line = nv.line then
            wait_for_victim(u, nv.vic);
          end;
        end;
      end;
    end;
  end;
end;

-- CLOCK

-- Issue is a D0 choice: a bubble, a tracker lookup or an Evict from
-- admission. Stages are evaluated from the registers of the cycle.
procedure clock(kind: OpKind; issue: boolean; t: ReqTrk; l: Line; a: Agent; coarse: boolean);
var
  n1: Stage;
  n2: Stage;
  n3: Stage;
  n4: Stage;
begin
  -- D3 resolve
  resolve(n4, coarse);

  -- D2 patch, oldest first so that the youngest write wins
  clear_stage(n3);
  if d2.valid then
    n3 := d2;
    patch(n3.row, n3.mask, hist[2]);
    patch(n3.row, n3.mask, hist[1]);
    if d4.valid then
      patch(n3.row, n3.mask, d4.write);
    end;
    if n3.kind = K_EVICT | n3.kind = K_PASS then
      undefine n3.mask;
    end;
  end;

  -- D1 data out and busy-way mask from the tracker registers
  clear_stage(n2);
  if d1.valid then
    n2 := d1;
    if n2.kind != K_EVICT & n2.kind != K_PASS then
      for w: Way do
        n2.mask[w] := false;
      end;
      for u: ReqTrk do
        if trk[u].state = T_LOCK then
          n2.mask[trk[u].way] := true;
        end;
      end;
    end;
  end;

  -- D0 issue, the RAM read sees the row before this cycle's write
  clear_stage(n1);
  if issue then
    n1.valid := true;
    n1.kind := kind;
    if kind = K_LOOKUP then
      n1.trk := t;
      n1.atomic := trk[t].atomic;
      n1.unique := trk[t].unique;
      n1.stash := trk[t].stash;
      n1.line := trk[t].line;
      n1.agent := trk[t].agent;
      trk[t].state := T_PIPE;
    elsif kind = K_PASS then
      n1.trk := t;
      n1.line := trk[t].line;
      n1.agent := trk[t].agent;
      n1.confirm := trk[t].phase = S_CONFIRM;
    elsif kind = K_REPLACE then
      n1.line := l;
    else
      n1.line := l;
      n1.agent := a;
      agent[l][a] := A_EVICT;
    end;
    n1.row := ram;
  end;

  -- D4 commit
  commit();

  hist[2] := hist[1];
  if d4.valid then
    hist[1] := d4.write;
  else
    clear_write(hist[1]);
  end;
  d4 := n4;
  d3 := n3;
  d2 := n2;
  d1 := n1;

  -- Drop window entries that no op in D1 or D2 will patch with, so that
  -- states differing only in dead history merge.
  if !d2.valid then
    clear_write(hist[2]);
    if !d1.valid then
      clear_write(hist[1]);
    end;
  end;
end;

-- The overflow mode bit can change between any two cycles, so the encoder
-- in D3 may read either value, and each clock step chooses it. It matters
-- only to an add.
function plain_lookup(s: Stage): boolean;
begin
  if s.valid then
    if s.kind = K_LOOKUP then
      return !s.atomic & !s.stash & !s.unique;
    end;
  end;
  return false;
end;

function mode_choice(mode: boolean): boolean;
begin
  if COARSE_ONLY then
    return mode;
  end;
  return !mode | (COARSE & plain_lookup(d3));
end;

ruleset mode: boolean do
  rule "clock, bubble"
    mode_choice(mode)
  ==>
  var
    t: ReqTrk;
    l: Line;
    a: Agent;
  begin
    clock(K_LOOKUP, false, t, l, a, mode);
  end;
end;

ruleset t: ReqTrk; mode: boolean do
  rule "clock, tracker lookup"
    trk[t].state = T_PEND & mode_choice(mode)
  ==>
  var
    l: Line;
    a: Agent;
  begin
    clock(K_LOOKUP, true, t, l, a, mode);
  end;
end;

function replace_in_flight(): boolean;
begin
  return (d1.valid & d1.kind = K_REPLACE) | (d2.valid & d2.kind = K_REPLACE)
         | (d3.valid & d3.kind = K_REPLACE) | (d4.valid & d4.kind = K_REPLACE);
end;

function line_leaving(): boolean;
begin
  for v: VicTrk do
    if vic[v].live & vic[v].home then
      return true;
    end;
  end;
  return false;
end;

function fill_waiting(): boolean;
begin
  for t: ReqTrk do
    if trk[t].state = T_LOCK & trk[t].atomic then
      if trk[t].fill then
        return true;
      end;
    end;
  end;
  return false;
end;

function slot_free(): boolean;
begin
  for x: Line do
    if resident[x] then
      return false;
    end;
  end;
  return true;
end;

-- A fill that finds the home buffer full makes the engine send its line to
-- the directory, one replacement at a time and none while a line is still
-- leaving.
ruleset l: Line; mode: boolean do
  rule "clock, replacement"
    resident[l] & fill_waiting() & !replace_in_flight() & !line_leaving()
    & mode_choice(mode)
  ==>
  var
    t: ReqTrk;
    a: Agent;
  begin
    clock(K_REPLACE, true, t, l, a, mode);
  end;
end;

ruleset l: Line; a: Agent; mode: boolean do
  rule "clock, Evict"
    agent[l][a] = A_HELD & mode_choice(mode)
  ==>
  var
    t: ReqTrk;
  begin
    clock(K_EVICT, true, t, l, a, mode);
  end;
end;

-- ADMISSION, TRACKERS AND VICTIMS

-- A new request joins the tail of its line's chain, which is the other
-- request tracker on the line if there is one, else a live victim.
function request_allowed(a: Agent): boolean;
begin
  if ONE_REQUEST then
    for x: Line do
      if agent[x][a] = A_REQ then
        return false;
      end;
    end;
  end;
  return true;
end;

function atomic_allowed(): boolean;
begin
  if ONE_ATOMIC then
    for u: ReqTrk do
      if trk[u].state != T_FREE & (trk[u].atomic | trk[u].stash) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- A new tracker waits behind a live victim of its line and every older
-- tracker of the line.
procedure admit_tracker(t: ReqTrk; l: Line; a: Agent; op: ReqKind; stash: boolean);
var
  v: VicSel;
begin
  undefine trk[t];
  trk[t].atomic := op = RQ_ATOMIC;
  trk[t].unique := op = RQ_UNIQUE;
  trk[t].stash := stash;
  trk[t].line := l;
  trk[t].agent := a;
  trk[t].state := T_PEND;
  v := live_victim_on(l);
  if v.valid then
    wait_for_victim(t, v.vic);
  end;
  for u: ReqTrk do
    if u != t & trk[u].state != T_FREE then
      if trk[u].line = l then
        wait_for_tracker(t, u);
      end;
    end;
  end;
end;

ruleset t: ReqTrk; l: Line; a: Agent; op: ReqKind do
  rule "request admitted"
    trk[t].state = T_FREE & agent[l][a] = A_NONE & request_allowed(a)
    & (op != RQ_ATOMIC | (ATOMICS & atomic_allowed()))
    & (op != RQ_UNIQUE | UNIQUE)
  ==>
  begin
    admit_tracker(t, l, a, op, false);
    agent[l][a] := A_REQ;
  end;
end;

-- A WriteStash joins its line's chain like any request. Its tracker names
-- the target, whose own state is left alone.
function stash_allowed(): boolean;
begin
  for u: ReqTrk do
    if trk[u].state != T_FREE & trk[u].stash then
      return false;
    end;
  end;
  return atomic_allowed();
end;

ruleset t: ReqTrk; l: Line; a: Agent do
  rule "WriteStash admitted"
    STASH & trk[t].state = T_FREE & stash_allowed()
  ==>
  begin
    admit_tracker(t, l, a, RQ_READ, true);
  end;
end;

-- The offer goes out once every invalidation is answered, and an evicting
-- sharer answers only after its Evict's Comp. The target accepts only with
-- nothing of the line outstanding, and a decline or a failed merge read
-- both lead to the free pass. The pass issues in the cycle of the answer,
-- and the tracker completes in its D4.
function sharers_answered(t: ReqTrk): boolean;
begin
  for a: Agent do
    if trk[t].sharers[a] & agent[trk[t].line][a] = A_EVICT then
      return false;
    end;
  end;
  return true;
end;

ruleset t: ReqTrk; accept: boolean; mode: boolean do
  rule "clock, stash answer and its pass"
    trk[t].state = T_LOCK & trk[t].stash & trk[t].phase = S_INVAL & sharers_answered(t)
    & mode_choice(mode)
    & (!accept
       | agent[trk[t].line][trk[t].agent] = A_NONE
       | (agent[trk[t].line][trk[t].agent] = A_HELD & trk[t].sharers[trk[t].agent]))
  ==>
  var
    l: Line;
    a: Agent;
  begin
    l := trk[t].line;
    for b: Agent do
      if trk[t].sharers[b] & agent[l][b] = A_HELD then
        agent[l][b] := A_NONE;
      end;
    end;
    if agent[l][trk[t].agent] = A_HELD then
      error "the target holds the line at the offer";
    end;
    if accept then
      agent[l][trk[t].agent] := A_STASH;
      trk[t].phase := S_CONFIRM;
    else
      trk[t].phase := S_FREE;
    end;
    undefine trk[t].sharers;
    clock(K_PASS, true, t, l, a, mode);
  end;
end;

-- An atomic or a ReadUnique that invalidated sharers waits for their
-- answers, which an evicting sharer holds until its Evict's Comp. An atomic's
-- fill then needs the one home buffer line to be free, and its own atomic
-- issues with the fill.
ruleset t: ReqTrk do
  rule "tracker completes"
    trk[t].state = T_LOCK
    & (!trk[t].stash | trk[t].phase = S_HOME)
    & (!trk[t].atomic
       | ((!trk[t].fill | slot_free())
          & forall a: Agent do
              !(trk[t].sharers[a] & agent[trk[t].line][a] = A_EVICT)
            end))
    & (!trk[t].unique
       | forall a: Agent do
           !(trk[t].sharers[a] & agent[trk[t].line][a] = A_EVICT)
         end)
  ==>
  var
    me: TrkId;
  begin
    if trk[t].atomic & trk[t].fill then
      if resident[trk[t].line] then
        error "line enters the home buffer twice";
      end;
      resident[trk[t].line] := true;
    end;
    if trk[t].atomic | trk[t].unique then
      for a: Agent do
        if trk[t].sharers[a] & agent[trk[t].line][a] = A_HELD then
          agent[trk[t].line][a] := A_NONE;
        end;
      end;
    end;
    if trk[t].atomic then
      agent[trk[t].line][trk[t].agent] := A_NONE;
    elsif !trk[t].stash then
      agent[trk[t].line][trk[t].agent] := A_HELD;
    end;
    undefine me;
    me.victim := false;
    me.req := t;
    wake(me, trk[t].line);
    undefine trk[t];
    trk[t].state := T_FREE;
  end;
end;

-- A sharer with an Evict outstanding holds its snoop response until the
-- Evict's Comp, so a victim cannot finish before those Evicts pass D4.
ruleset v: VicTrk do
  rule "victim completes"
    vic[v].live
    & forall a: Agent do
        !(vic[v].sharers[a] & agent[vic[v].line][a] = A_EVICT)
      end
  ==>
  var
    me: TrkId;
  begin
    for a: Agent do
      if vic[v].sharers[a] & agent[vic[v].line][a] = A_HELD then
        agent[vic[v].line][a] := A_NONE;
      end;
    end;
    if vic[v].home then
      if !resident[vic[v].line] then
        error "home buffer line written back twice";
      end;
      resident[vic[v].line] := false;
    end;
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
var
  n: 0 .. AGENT_COUNT;
begin
  for w: Way do
    clear_entry(ram[w]);
  end;
  clear_write(hist[1]);
  clear_write(hist[2]);
  clear_stage(d1);
  clear_stage(d2);
  clear_stage(d3);
  clear_stage(d4);
  for t: ReqTrk do
    undefine trk[t];
    trk[t].state := T_FREE;
  end;
  for v: VicTrk do
    undefine vic[v];
    vic[v].live := false;
  end;
  for l: Line do
    for a: Agent do
      agent[l][a] := A_NONE;
    end;
    truth_absent(l);
    resident[l] := false;
  end;
  undefine group;
  if COARSE then
    n := 0;
    for a: Agent do
      group[a] := n / GROUP_SIZE;
      n := n + 1;
    end;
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

invariant "a home-owned entry is in the home buffer or its fill is held"
  forall l: Line do
    truth[l].home ->
      (resident[l]
       | (d4.valid & d4.kind = K_LOOKUP & d4.line = l & d4.bounce = B_NONE & d4.fill)
       | exists t: ReqTrk do
           trk[t].state = T_LOCK & trk[t].atomic & trk[t].line = l & trk[t].fill
         end)
  end;

invariant "a locked line keeps its entry"
  forall t: ReqTrk do
    (trk[t].state = T_LOCK
     & !(trk[t].stash & trk[t].phase = S_FREE))
    -> truth[trk[t].line].present
  end;

invariant "a stash-offered entry has its WriteStash"
  forall l: Line do
    truth[l].stash ->
      exists t: ReqTrk do
        (trk[t].state = T_PIPE | trk[t].state = T_LOCK)
        & trk[t].stash & trk[t].line = l & trk[t].agent = truth[l].target
      end
  end;

invariant "one live victim per line"
  forall v: VicTrk do
    forall x: VicTrk do
      (v != x & vic[v].live & vic[x].live) -> vic[v].line != vic[x].line
    end
  end;

function evict_of(s: Stage; l: Line; a: Agent): boolean;
begin
  if s.valid then
    if s.kind = K_EVICT then
      return s.line = l & s.agent = a;
    end;
  end;
  return false;
end;

function sharer_kind(l: Line): EntryState;
begin
  if truth[l].present & !truth[l].home & !truth[l].stash then
    return truth[l].kind;
  end;
  return E_INV;
end;

invariant "every holder of a coarse entry lies in a set group"
  forall l: Line do
    sharer_kind(l) = E_COARSE ->
      forall a: Agent do
        truth[l].sharers[a] -> truth[l].groups[group[a]]
      end
  end;

-- A copy that the directory no longer lists is on its way out, through an
-- invalidation, a victim or an Evict that has passed D3.
function copy_covered(l: Line; a: Agent): boolean;
begin
  if truth[l].present then
    if truth[l].sharers[a] then
      return true;
    end;
  end;
  for t: ReqTrk do
    if trk[t].state = T_LOCK & trk[t].line = l then
      if !trk[t].stash | trk[t].phase = S_INVAL | trk[t].phase = S_HOME then
        if trk[t].sharers[a] then
          return true;
        end;
      end;
    end;
  end;
  for v: VicTrk do
    if vic[v].live & vic[v].line = l then
      if vic[v].sharers[a] then
        return true;
      end;
    end;
  end;
  if d4.valid & d4.line = l then
    if d4.kind = K_LOOKUP then
      if d4.dropped[a] then
        return true;
      end;
    end;
  end;
  if d4.valid & d4.victim.valid then
    if d4.victim.line = l & d4.victim.sharers[a] then
      return true;
    end;
  end;
  return evict_of(d4, l, a);
end;

invariant "the directory covers every copy"
  forall l: Line do
    forall a: Agent do
      (agent[l][a] = A_HELD | agent[l][a] = A_EVICT) -> copy_covered(l, a)
    end
  end;

invariant "the directory lists only agents with a copy or a request"
  forall l: Line do
    forall a: Agent do
      (truth[l].present & !truth[l].home & !truth[l].stash & truth[l].sharers[a])
      -> agent[l][a] != A_NONE
    end
  end;

-- An Evict leaves the pipeline only through its Comp in D4.
function evict_in_flight(s: Stage; l: Line; a: Agent): boolean;
begin
  if s.valid then
    if s.kind = K_EVICT then
      return s.line = l & s.agent = a;
    end;
  end;
  return false;
end;

invariant "every outstanding Evict is in the pipeline"
  forall l: Line do
    forall a: Agent do
      agent[l][a] = A_EVICT ->
        (evict_in_flight(d1, l, a) | evict_in_flight(d2, l, a)
         | evict_in_flight(d3, l, a) | evict_in_flight(d4, l, a))
    end
  end;

liveness "requests and Evicts drain"
  !DRAIN_CHECK
  | forall l: Line do
    forall a: Agent do
      agent[l][a] != A_REQ & agent[l][a] != A_EVICT & agent[l][a] != A_STASH
    end
  end
  & forall t: ReqTrk do
    trk[t].state = T_FREE | !trk[t].stash
  end;

-- COVERS

-- One line leaves no other line to fill, so the replacement covers and the
-- covers of a pass beside another line are left to larger runs.
cover "replacement takes its line out"
  LINE_COUNT < 2 | !ATOMICS
  | d4.valid & d4.kind = K_REPLACE & d4.victim.valid;

cover "replacement refused on a busy way"
  LINE_COUNT < 2 | !ATOMICS
  | d4.valid & d4.kind = K_REPLACE & d4.bounce = B_SET_BUSY;

cover "lookup in D3 behind the replacement of its line in D4"
  LINE_COUNT < 2 | !ATOMICS
  | d4.valid & d4.kind = K_REPLACE & d4.victim.valid
  & d3.valid & d3.kind = K_LOOKUP & d3.line = d4.line;

-- Two lines leave no line for the miss, so the cover is left to larger runs.
cover "miss in D3 behind a replacement in D4"
  LINE_COUNT < 3 | !ATOMICS
  | d4.valid & d4.kind = K_REPLACE & d4.victim.valid
  & d3.valid & d3.kind = K_LOOKUP & d3.line != d4.line
  & find_way(d3.row, d3.line) < 0;

cover "fill waiting for the home buffer"
  !ATOMICS
  | fill_waiting();

cover "atomic bound to a resident line"
  !ATOMICS
  | exists t: ReqTrk do
    trk[t].state = T_LOCK & trk[t].atomic & !trk[t].fill
  end;

-- STASH COVERS

function lookup_of_stash(s: Stage): boolean;
begin
  if s.valid then
    if s.kind = K_LOOKUP then
      return s.stash;
    end;
  end;
  return false;
end;

cover "Evict from the target in D3 behind its stash lookup in D4"
  !STASH
  | lookup_of_stash(d4) & d4.bounce = B_NONE & evict_of(d3, d4.line, d4.agent);

cover "Evict from the target in D4 ahead of its stash lookup in D3"
  !STASH
  | lookup_of_stash(d3) & evict_of(d4, d3.line, d3.agent) & d4.write.valid;

cover "Evict from the target in D3 two behind its stash lookup"
  !STASH
  | lookup_of_stash(d2) & evict_of(d3, d2.line, d2.agent);

-- Two lines leave no line to victimize, as for the replacement cover above.
cover "stash lookup that creates a victim"
  LINE_COUNT < 3 | !STASH
  | lookup_of_stash(d4) & d4.victim.valid;

cover "stash lookup on a home-owned entry"
  !STASH | !ATOMICS
  | exists t: ReqTrk do trk[t].state = T_LOCK & trk[t].stash & trk[t].phase = S_HOME end;

cover "target declines with its own request outstanding"
  !STASH
  | exists t: ReqTrk do
    trk[t].state = T_LOCK & trk[t].stash & trk[t].phase = S_FREE
    & agent[trk[t].line][trk[t].agent] = A_REQ
  end;

cover "confirm pass in D4 with a miss of another line in D3"
  LINE_COUNT < 2 | !STASH
  | d4.valid & d4.kind = K_PASS & d4.confirm
  & d3.valid & d3.kind = K_LOOKUP & d3.line != d4.line;

cover "free pass in D4 with a miss of another line in D3"
  LINE_COUNT < 2 | !STASH
  | d4.valid & d4.kind = K_PASS & !d4.confirm
  & d3.valid & d3.kind = K_LOOKUP & d3.line != d4.line;

-- COARSE COVERS

cover "coarse entry with a clear group"
  !COARSE
  | exists l: Line do
    sharer_kind(l) = E_COARSE & exists g: Group do !truth[l].groups[g] end
  end;

cover "counted and coarse entries side by side"
  LINE_COUNT < 2 | !COARSE | COARSE_ONLY
  | exists l: Line do
    exists x: Line do
      sharer_kind(l) = E_CNT & sharer_kind(x) = E_COARSE
    end
  end;

cover "add to a coarse entry from a non-holder in a set group"
  !COARSE
  | plain_lookup(d3) & sharer_kind(d3.line) = E_COARSE
  & truth[d3.line].groups[group[d3.agent]];

cover "add to a coarse entry in D3"
  !COARSE
  | plain_lookup(d3) & sharer_kind(d3.line) = E_COARSE;

cover "add to a counted entry in D3"
  !COARSE | COARSE_ONLY
  | plain_lookup(d3) & sharer_kind(d3.line) = E_CNT;

cover "add to a coarse entry that sets a clear group"
  !COARSE
  | plain_lookup(d3) & sharer_kind(d3.line) = E_COARSE
  & !truth[d3.line].groups[group[d3.agent]];

cover "ReadUnique on a coarse entry"
  !COARSE | !UNIQUE
  | d3.valid & d3.kind = K_LOOKUP & d3.unique & sharer_kind(d3.line) = E_COARSE;

cover "atomic on a coarse entry"
  !COARSE | !ATOMICS
  | d3.valid & d3.kind = K_LOOKUP & d3.atomic & sharer_kind(d3.line) = E_COARSE;

cover "WriteStash on a coarse entry"
  !COARSE | !STASH
  | d3.valid & d3.kind = K_LOOKUP & d3.stash & sharer_kind(d3.line) = E_COARSE;

-- The RAM still holds the coarse entry that the ReadUnique in D4 replaces.
cover "Evict in D3 behind a ReadUnique on a coarse entry in D4"
  !COARSE | !UNIQUE
  | d4.valid & d4.kind = K_LOOKUP & d4.unique & d4.bounce = B_NONE
  & ram[d4.write.way].state = E_COARSE
  & d3.valid & d3.kind = K_EVICT & d3.line = d4.line;

-- Two trackers finishing on coarse lines of the set in consecutive cycles,
-- seen by an op that patches both in D2, and by one that patches the older
-- in D2 and the younger in D3.
function coarse_writes_in_a_row(): boolean;
begin
  if d4.valid & hist[1].valid then
    if d4.kind = K_LOOKUP & d4.write.valid & hist[1].claim then
      return d4.write.entry.state = E_COARSE & hist[1].entry.state = E_COARSE
             & d4.write.way != hist[1].way;
    end;
  end;
  return false;
end;

cover "op in D1 behind coarse writes in D4 and the cycle before"
  LINE_COUNT < 2 | !COARSE
  | coarse_writes_in_a_row() & d1.valid;

-- With two request trackers the op in D3 is an Evict.
cover "op in D3 behind coarse writes in D4 and the cycle before"
  LINE_COUNT < 2 | !COARSE
  | coarse_writes_in_a_row() & d3.valid;

-- An Evict in D4 that frees a coarse entry. The RAM still holds the entry.
function coarse_free_in_d4(): boolean;
begin
  if d4.valid then
    if d4.kind = K_EVICT & d4.write.valid then
      return d4.write.entry.state = E_INV & ram[d4.write.way].state = E_COARSE;
    end;
  end;
  return false;
end;

cover "lookup in D3 of a coarse line freed in D4"
  !COARSE
  | coarse_free_in_d4() & d3.valid & d3.kind = K_LOOKUP & d3.line = d4.line;

cover "lookup in D2 of a coarse line freed in D4"
  !COARSE
  | coarse_free_in_d4() & d2.valid & d2.kind = K_LOOKUP & d2.line = d4.line;

cover "miss in D3 that takes the way of a coarse entry freed in D4"
  LINE_COUNT < 3 | !COARSE
  | coarse_free_in_d4() & d3.valid & d3.kind = K_LOOKUP & d3.line != d4.line
  & find_way(d3.row, d3.line) < 0
  & forall w: Way do d3.row[w].state != E_INV end;
