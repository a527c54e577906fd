-- SIZES

const
  CA_COUNT: 3;
  PTR_COUNT: 2;
  LINE_COUNT: 1;       -- lines modelled in full, a second line only takes ways and the home buffer slot
  WAY_COUNT: 1;
  CHAIN_LEN: 4;        -- one request per agent and line
  CA_ATOMICS: true;
  IO_ATOMICS: true;
  READ_ONCE: true;
  WRITE_PARTIAL: true;
  WRITE_STASH: true;
  STASH_FULL: true;    -- a WriteStash may write every byte and read nothing
  COARSE: true;        -- OVERFLOW_MODE may be written at any step
  GROUP_COUNT: 2;      -- one agent alone in the last group, the others in group 0
  CLEAR_GROUP: PTR_COUNT + 1 < CA_COUNT & GROUP_COUNT > 1;  -- an overflow can leave a group clear

type
  Ca: scalarset(CA_COUNT);
  Line: 0 .. LINE_COUNT - 1;
  Way: 0 .. WAY_COUNT - 1;
  WaySel: -1 .. WAY_COUNT - 1;
  Slot: 0 .. PTR_COUNT - 1;
  Group: 0 .. GROUP_COUNT - 1;
  GroupSet: array [Group] of boolean;
  Count: 0 .. CA_COUNT;
  ChainPos: 0 .. CHAIN_LEN - 1;
  ChainLen: 0 .. CHAIN_LEN;

  -- A line has two lanes of one bit. Caching agents and atomics write the
  -- high lane and the I/O agent writes the low lane, so every partial-write
  -- merge is visible. The values are scalarsets because only their equality
  -- matters, so symmetry reduction merges states that differ by a flip.
  LoBit: scalarset(2);
  HiBit: scalarset(2);
  Data: record
    lo: LoBit;
    hi: HiBit;
  end;

  CaState: enum {
    CA_I, CA_S, CA_E, CA_M,
    CA_ISD,            -- ReadShared outstanding
    CA_IMD,            -- ReadUnique outstanding
    CA_SMA,            -- Upgrade outstanding, copy held
    CA_IMA,            -- Upgrade outstanding, copy lost to a snoop
    CA_SEV,            -- Evict outstanding from S
    CA_EEV,            -- Evict outstanding from E
    CA_EVF,            -- Evict outstanding, forwarded, response held
    CA_MWB,            -- WriteBack outstanding, buffer not yet snooped
    CA_WBI,            -- WriteBack outstanding, snooped to I
    CA_AMO,            -- atomic outstanding, no copy
    CA_STA             -- stash accepted, CompData still to come
  };
  IoState: enum { IO_IDLE, IO_RO, IO_WP, IO_WPD, IO_WS, IO_WSD, IO_AMO };
  Grant: enum { G_I, G_S, G_E, G_M };

  Op: enum { OP_NONE, OP_RS, OP_RU, OP_UPG, OP_WB, OP_EVICT, OP_RO, OP_WP, OP_WS, OP_AMO };
  SnpOp: enum { SNP_NONE, SNP_INV, SNP_INVD, SNP_FWDS, SNP_FWDU, SNP_FWDO, SNP_STASH };
  HomeMsg: enum { H_NONE, H_COMP, H_DBID, H_COMPDBID, H_COMPDATA, H_FWDDATA };
  -- D_STASH: offered to the target named in owner, D_OTHER: way held by the second line
  DirState: enum { D_INV, D_PTR, D_CNT, D_COARSE, D_OWN, D_HOME, D_STASH, D_OTHER };
  Phase: enum {
    T_SNOOP,           -- snoops, memory read or fill outstanding
    T_ACK,
    T_DATA,
    T_RECALL,          -- on a home-owned line, copy and release still to run
    T_STASH            -- SnpStash outstanding
  };
  HbState: enum { HB_NONE, HB_FILL, HB_VALID };

  Pointer: record
    valid: boolean;
    id: Ca;
  end;

  Entry: record
    state: DirState;
    tag: Line;
    ptr: array [Slot] of Pointer;
    count: Count;
    groups: GroupSet;
    owner: Ca;
  end;

  Snoop: record
    op: SnpOp;
    fwd_io: boolean;
    fwd_to: Ca;
  end;

  SnoopResp: record
    valid: boolean;
    forwarded: boolean;
    evicting: boolean;
    has_data: boolean;
    data: Data;
    accept: boolean;   -- answer to SnpStash
  end;

  ToAgent: record
    msg: HomeMsg;
    grant: Grant;
    data: Data;
  end;

  ToHome: record
    valid: boolean;
    full: boolean;     -- every byte enabled, both lanes written
    data: Data;
  end;

  -- requester of a tracker, a caching agent or the I/O agent
  Requester: record
    io: boolean;
    id: Ca;
  end;

  CaLine: record
    state: CaState;
    data: Data;
  end;

  Tracker: record
    active: boolean;
    requester: Requester;
    op: Op;
    phase: Phase;
    pending: Count;
    fwd: boolean;
    owner: Ca;
    mem_read: boolean;
    grant: Grant;
    dirty: boolean;
    buf: Data;
    not_fwd: boolean;
    evicting: boolean;
    acked: boolean;
    target: Ca;        -- WriteStash
    coarse: boolean;   -- the lookup invalidated a coarse entry
    groups: GroupSet;  -- its group vector
  end;

  Victim: record
    active: boolean;
    pending: Count;
    dirty: boolean;
    buf: Data;
  end;

  HomeLine: record
    state: HbState;
    data: Data;
  end;

  -- The line's wait chain in arrival order, head at 0. A queued atomic is
  -- bound to the resident line and issues from the head without a lookup.
  Waiter: record
    r: Requester;
    op: Op;
    queued: boolean;
    target: Ca;        -- WriteStash
  end;

  Chain: record
    len: ChainLen;
    ent: array [ChainPos] of Waiter;
  end;

var
  dir: array [Way] of Entry;
  trk: array [Line] of Tracker;
  vic: array [Line] of Victim;
  mem: array [Line] of Data;
  latest: array [Line] of Data;
  hb: array [Line] of HomeLine;
  chain: array [Line] of Chain;

  ca: array [Ca] of array [Line] of CaLine;
  io: array [Line] of IoState;

  -- channels, one slot per agent and line
  evict: array [Ca] of array [Line] of boolean;
  snp: array [Ca] of array [Line] of Snoop;
  srsp: array [Ca] of array [Line] of SnoopResp;
  ack: array [Ca] of array [Line] of boolean;
  dhome: array [Ca] of array [Line] of ToHome;
  toag: array [Ca] of array [Line] of ToAgent;
  io_dhome: array [Line] of ToHome;
  io_toag: array [Line] of ToAgent;

  held: array [Ca] of array [Line] of boolean;  -- SnpStash reached the target with its Evict outstanding

  overflow_mode: boolean;                      -- FEATURE_CTRL.OVERFLOW_MODE
  group: array [Ca] of Group;                  -- fixed at the start

-- DIRECTORY HELPERS

function find_way(l: Line): WaySel;
begin
  for w: Way do
    if dir[w].state != D_INV & dir[w].state != D_OTHER then
      if dir[w].tag = l then
        return w;
      end;
    end;
  end;
  return -1;
end;

function replaceable(w: Way): boolean;
begin
  if dir[w].state = D_OTHER then
    return true;
  end;
  return !trk[dir[w].tag].active;
end;

-- Victim choice takes an invalid way first, else a way whose line is not locked.
function place_way(l: Line): WaySel;
begin
  for w: Way do
    if dir[w].state = D_INV then
      return w;
    end;
  end;
  for w: Way do
    if replaceable(w) then
      return w;
    end;
  end;
  return -1;
end;

function needs_way(op: Op): boolean;
begin
  return op = OP_RS | op = OP_RU | op = OP_UPG | op = OP_WS | op = OP_AMO;
end;

function listed(w: Way; a: Ca): boolean;
begin
  for s: Slot do
    if dir[w].ptr[s].valid then
      if dir[w].ptr[s].id = a then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure clear_entry(w: Way);
begin
  undefine dir[w];
  dir[w].state := D_INV;
end;

procedure set_owner(w: Way; l: Line; a: Ca);
begin
  undefine dir[w];
  dir[w].state := D_OWN;
  dir[w].tag := l;
  dir[w].owner := a;
end;

procedure set_stash(w: Way; l: Line; t: Ca);
begin
  undefine dir[w];
  dir[w].state := D_STASH;
  dir[w].tag := l;
  dir[w].owner := t;
end;

procedure set_home(w: Way; l: Line);
begin
  undefine dir[w];
  dir[w].state := D_HOME;
  dir[w].tag := l;
end;

procedure set_pointer(w: Way; l: Line; a: Ca);
begin
  undefine dir[w];
  dir[w].state := D_PTR;
  dir[w].tag := l;
  for s: Slot do
    dir[w].ptr[s].valid := false;
  end;
  dir[w].ptr[0].valid := true;
  dir[w].ptr[0].id := a;
end;

-- A coarse entry has no membership. Its add always counts and sets the
-- agent's group bit, whatever the bits say.
procedure add_sharer(w: Way; a: Ca);
var
  placed: boolean;
  groups: GroupSet;
begin
  if dir[w].state = D_CNT | dir[w].state = D_COARSE then
    if dir[w].count = CA_COUNT then
      error "sharer count overflow";
    end;
    dir[w].count := dir[w].count + 1;
    if dir[w].state = D_COARSE then
      dir[w].groups[group[a]] := true;
    end;
  elsif !listed(w, a) then
    placed := false;
    for s: Slot do
      if !placed & !dir[w].ptr[s].valid then
        dir[w].ptr[s].valid := true;
        dir[w].ptr[s].id := a;
        placed := true;
      end;
    end;

    -- overflow, to the kind that the mode selects now
    if !placed then
      if overflow_mode then
        for g: Group do
          groups[g] := false;
        end;
        for s: Slot do
          groups[group[dir[w].ptr[s].id]] := true;
        end;
        groups[group[a]] := true;
        undefine dir[w].ptr;
        dir[w].state := D_COARSE;
        dir[w].groups := groups;
      else
        undefine dir[w].ptr;
        dir[w].state := D_CNT;
      end;
      dir[w].count := PTR_COUNT + 1;
    end;
  end;
end;

procedure remove_sharer(w: Way; a: Ca);
var
  left: boolean;
begin
  switch dir[w].state
  case D_PTR:
    left := false;
    for s: Slot do
      if dir[w].ptr[s].valid then
        if dir[w].ptr[s].id = a then
          dir[w].ptr[s].valid := false;
          undefine dir[w].ptr[s].id;
        else
          left := true;
        end;
      end;
    end;
    if !left then
      clear_entry(w);
    end;
  case D_CNT, D_COARSE:
    if dir[w].count = 0 then
      error "sharer count underflow";
    end;
    dir[w].count := dir[w].count - 1;
    if dir[w].count = 0 then
      clear_entry(w);
    end;
  case D_OWN:
    if dir[w].owner = a then
      clear_entry(w);
    end;
  else
  end;
end;

-- MESSAGE HELPERS

procedure send_snoop(t: Ca; l: Line; op: SnpOp);
begin
  if snp[t][l].op != SNP_NONE then
    error "second snoop to one agent and line";
  end;
  snp[t][l].op := op;
end;

procedure send_forward(t: Ca; l: Line; op: SnpOp; r: Requester);
begin
  send_snoop(t, l, op);
  snp[t][l].fwd_io := r.io;
  if !r.io then
    snp[t][l].fwd_to := r.id;
  end;
end;

procedure send_ca(a: Ca; l: Line; msg: HomeMsg; grant: Grant);
begin
  if toag[a][l].msg != H_NONE then
    error "second response to one agent and line";
  end;
  toag[a][l].msg := msg;
  toag[a][l].grant := grant;
end;

-- A final response to the I/O agent is taken at once, because the agent
-- only goes idle on it and may then issue at any later time. DBIDResp waits
-- in the channel, since the WriteData that answers it can come late.
procedure send_io(l: Line; msg: HomeMsg);
begin
  if msg = H_DBID then
    if io_toag[l].msg != H_NONE then
      error "second response to the I/O agent on one line";
    end;
    io_toag[l].msg := msg;
    io_toag[l].grant := G_I;
    return;
  end;
  switch io[l]
  case IO_RO:
    if msg != H_COMPDATA & msg != H_FWDDATA then
      error "ReadOnce got an unexpected response";
    end;
  case IO_WPD:
    if msg != H_COMP then
      error "WritePartial got an unexpected response after its data";
    end;
  case IO_WSD:
    if msg != H_COMP then
      error "WriteStash got an unexpected response after its data";
    end;
  case IO_AMO:
    if msg != H_COMPDATA then
      error "atomic got an unexpected response";
    end;
  else
    error "I/O agent got a response with no request";
  end;
  io[l] := IO_IDLE;
end;

function evicting(s: CaState): boolean;
begin
  return s = CA_SEV | s = CA_EEV | s = CA_EVF;
end;

procedure drop(a: Ca; l: Line; state: CaState);
begin
  undefine ca[a][l].data;
  ca[a][l].state := state;
end;

-- An atomic's result to a caching agent is taken at once too.
procedure send_data(r: Requester; l: Line; msg: HomeMsg; grant: Grant; data: Data);
begin
  if r.io then
    send_io(l, msg);
  elsif ca[r.id][l].state = CA_AMO then
    if msg != H_COMPDATA then
      error "atomic got an unexpected response";
    end;
    drop(r.id, l, CA_I);
  else
    send_ca(r.id, l, msg, grant);
    toag[r.id][l].data := data;
  end;
end;

procedure send_resp(a: Ca; l: Line; forwarded: boolean; evicting: boolean);
begin
  if srsp[a][l].valid then
    error "second snoop response from one agent and line";
  end;
  srsp[a][l].valid := true;
  srsp[a][l].forwarded := forwarded;
  srsp[a][l].evicting := evicting;
  srsp[a][l].has_data := false;
  srsp[a][l].accept := false;
end;

procedure send_resp_data(a: Ca; l: Line; forwarded: boolean; evicting: boolean; data: Data);
begin
  send_resp(a, l, forwarded, evicting);
  srsp[a][l].has_data := true;
  srsp[a][l].data := data;
end;

procedure send_ack(a: Ca; l: Line);
begin
  if ack[a][l] then
    error "second CompAck from one agent and line";
  end;
  ack[a][l] := true;
end;

procedure release(l: Line);
begin
  undefine trk[l];
  trk[l].active := false;
end;

procedure reply_from_memory(l: Line);
begin
  if mem[l] != latest[l] then
    error "memory read returns stale data";
  end;
  send_data(trk[l].requester, l, H_COMPDATA, trk[l].grant, mem[l]);
end;

-- Only a caching agent's own ReadUnique or Upgrade leaves out its requester.
-- Every other invalidation passes this.
function no_exclusion(): Requester;
var
  r: Requester;
begin
  undefine r;
  r.io := true;
  return r;
end;

-- Pointer-mode snoops go to the listed slots, counted mode to every caching
-- agent but the excluded one, coarse mode to every caching agent of a set
-- group but the excluded one.
procedure snoop_sharers(w: Way; l: Line; exclude: Requester; var pending: Count);
begin
  switch dir[w].state
  case D_PTR:
    for s: Slot do
      if dir[w].ptr[s].valid then
        if exclude.io | dir[w].ptr[s].id != exclude.id then
          send_snoop(dir[w].ptr[s].id, l, SNP_INV);
          pending := pending + 1;
        end;
      end;
    end;
  case D_CNT:
    for c: Ca do
      if exclude.io | c != exclude.id then
        send_snoop(c, l, SNP_INV);
        pending := pending + 1;
      end;
    end;
  case D_COARSE:
    for c: Ca do
      if dir[w].groups[group[c]] & (exclude.io | c != exclude.id) then
        send_snoop(c, l, SNP_INV);
        pending := pending + 1;
      end;
    end;
  else
    error "sharer snoops of an entry without sharers";
  end;
end;

-- ATOMIC ENGINE

function other_hi(x: HiBit): HiBit;
begin
  for y: HiBit do
    if y != x then
      return y;
    end;
  end;
  return x;
end;

function other_lo(x: LoBit): LoBit;
begin
  for y: LoBit do
    if y != x then
      return y;
    end;
  end;
  return x;
end;

-- The engine executes an atomic on the home buffer line, flips the high lane
-- and returns the old value.
procedure execute(l: Line; r: Requester);
var
  old: Data;
begin
  if hb[l].state != HB_VALID then
    error "atomic executes on a line not in the home buffer";
  end;
  old := hb[l].data;
  hb[l].data.hi := other_hi(old.hi);
  latest[l].hi := hb[l].data.hi;
  send_data(r, l, H_COMPDATA, G_I, old);
end;

-- A line that leaves the home buffer drops its queued atomics back to
-- lookups, in their places in the chain.
procedure release_home_line(l: Line);
begin
  undefine hb[l];
  hb[l].state := HB_NONE;
  for i: ChainPos do
    if i < chain[l].len then
      chain[l].ent[i].queued := false;
    end;
  end;
end;

-- The copy and the write-back of a home-owned victim run at once, because no
-- atomic of the model is ever in flight in the engine.
procedure create_victim(w: Way);
var
  old: Line;
begin
  old := dir[w].tag;
  if vic[old].active then
    error "victim created on a line with a live victim";
  end;
  if dir[w].state = D_HOME then
    if hb[old].state != HB_VALID then
      error "write-back of a line not in the home buffer";
    end;
    mem[old] := hb[old].data;
    release_home_line(old);
    clear_entry(w);
    return;
  end;
  if dir[w].state = D_STASH then
    error "victim of a stash-offered entry";
  end;
  vic[old].active := true;
  vic[old].pending := 0;
  vic[old].dirty := false;
  switch dir[w].state
  case D_PTR, D_CNT, D_COARSE:
    snoop_sharers(w, old, no_exclusion(), vic[old].pending);
  case D_OWN:
    send_snoop(dir[w].owner, old, SNP_INVD);
    vic[old].pending := 1;
  else
  end;
  clear_entry(w);
end;

-- WAIT CHAIN

procedure chain_push(l: Line; r: Requester; op: Op; queued: boolean);
begin
  if chain[l].len = CHAIN_LEN then
    error "wait chain overflow";
  end;
  chain[l].ent[chain[l].len].r := r;
  chain[l].ent[chain[l].len].op := op;
  chain[l].ent[chain[l].len].queued := queued;
  chain[l].len := chain[l].len + 1;
end;

procedure chain_pop(l: Line);
begin
  for i: ChainPos do
    if i + 1 < chain[l].len then
      chain[l].ent[i] := chain[l].ent[i + 1];
    end;
  end;
  chain[l].len := chain[l].len - 1;
  undefine chain[l].ent[chain[l].len];
end;

function queued_on(l: Line): boolean;
begin
  for i: ChainPos do
    if i < chain[l].len then
      if chain[l].ent[i].queued then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Admission. An atomic whose line is resident, and whose line has no tracker
-- or an atomic at the tail, joins the queue and sends no lookup. A live
-- victim is a tracker here. DBIDResp and the operand are folded into the
-- request.
procedure amo_admit(r: Requester; l: Line);
var
  join: boolean;
begin
  join := false;
  if hb[l].state = HB_VALID & !vic[l].active then
    if chain[l].len > 0 then
      join := chain[l].ent[chain[l].len - 1].op = OP_AMO;
    elsif trk[l].active then
      join := trk[l].op = OP_AMO;
    else
      join := true;
    end;
  end;
  chain_push(l, r, OP_AMO, join);
end;

-- TRACKER COMPLETION

function ready(l: Line): boolean;
begin
  return trk[l].active & trk[l].phase = T_SNOOP & trk[l].pending = 0
         & ((trk[l].op != OP_WP & trk[l].op != OP_WS) | io_dhome[l].valid);
end;

-- After the reply only the CompAck is awaited, so the rest of the tracker is
-- dropped.
procedure await_ack(l: Line);
var
  r: Requester;
  op: Op;
  acked: boolean;
begin
  r := trk[l].requester;
  op := trk[l].op;
  acked := trk[l].acked;
  if acked then
    release(l);
  else
    undefine trk[l];
    trk[l].active := true;
    trk[l].requester := r;
    trk[l].op := op;
    trk[l].acked := false;
    trk[l].phase := T_ACK;
  end;
end;

-- A request on a home-owned line runs once it heads the chain, so every
-- atomic queued ahead of it has executed. Reads and upgrades take the line
-- out of the home buffer, and a WritePartial merges into it.
procedure recall(l: Line);
var
  w: WaySel;
  data: Data;
begin
  w := find_way(l);
  if w < 0 | hb[l].state != HB_VALID then
    error "recall without a resident home-owned line";
  end;
  if dir[w].state != D_HOME then
    error "recall of a line that is not home owned";
  end;
  data := hb[l].data;
  switch trk[l].op
  case OP_RS:
    mem[l] := data;
    send_ca(trk[l].requester.id, l, H_COMPDATA, G_E);
    toag[trk[l].requester.id][l].data := data;
    set_owner(w, l, trk[l].requester.id);
    release_home_line(l);
    await_ack(l);
  case OP_RU, OP_UPG:
    send_ca(trk[l].requester.id, l, H_COMPDATA, G_M);
    toag[trk[l].requester.id][l].data := data;
    set_owner(w, l, trk[l].requester.id);
    release_home_line(l);
    await_ack(l);
  case OP_WP, OP_WS:
    hb[l].data.lo := io_dhome[l].data.lo;
    latest[l].lo := io_dhome[l].data.lo;
    if io_dhome[l].full then
      hb[l].data.hi := io_dhome[l].data.hi;
      latest[l].hi := io_dhome[l].data.hi;
    end;
    undefine io_dhome[l];
    io_dhome[l].valid := false;
    send_io(l, H_COMP);
    release(l);
  else
    error "recall by an unknown op";
  end;
end;

procedure finish(l: Line);
var
  merged: Data;
  w: WaySel;
begin
  switch trk[l].op
  case OP_RS, OP_RU, OP_UPG:
    if trk[l].fwd & !trk[l].not_fwd then
      if trk[l].dirty then
        mem[l] := trk[l].buf;
      end;
      if trk[l].evicting & trk[l].op = OP_RS then
        w := find_way(l);
        if w >= 0 then
          remove_sharer(w, trk[l].owner);
        end;
      end;
    elsif trk[l].mem_read | trk[l].fwd then
      reply_from_memory(l);
    else
      send_ca(trk[l].requester.id, l, H_COMP, G_E);
    end;
    await_ack(l);

  case OP_RO:
    if !(trk[l].fwd & !trk[l].not_fwd) then
      reply_from_memory(l);
    end;
    release(l);

  -- The fill installs the owner's data, or memory's when the owner sent
  -- none, and the tracker's own atomic issues. Fill and issue are one step,
  -- because the tracker holds the line between them.
  case OP_AMO:
    if trk[l].dirty then
      hb[l].data := trk[l].buf;
    else
      if mem[l] != latest[l] then
        error "fill reads stale memory";
      end;
      hb[l].data := mem[l];
    end;
    hb[l].state := HB_VALID;
    execute(l, trk[l].requester);
    release(l);

  case OP_WP:
    if trk[l].dirty then
      merged := trk[l].buf;
    else
      merged := mem[l];
    end;
    merged.lo := io_dhome[l].data.lo;
    undefine io_dhome[l];
    io_dhome[l].valid := false;
    mem[l] := merged;
    latest[l].lo := merged.lo;
    send_io(l, H_COMP);
    release(l);

  else
    error "tracker finishing an unknown op";
  end;
end;

-- A fill that finds the one slot held by the second line replaces that
-- line, whose write-back and clear touch nothing modelled.
procedure take_home_slot(l: Line);
begin
  if hb[l].state != HB_NONE then
    error "fill of a line already in the home buffer";
  end;
  hb[l].state := HB_FILL;
end;

-- LOOKUP

-- One atomic pass of the request through the directory pipeline. It writes
-- the final entry at once and starts the snoops, as D3 and D4 do.
procedure lookup(head: Waiter; l: Line);
var
  r: Requester;
  op: Op;
  w: WaySel;
  a: Ca;
begin
  r := head.r;
  op := head.op;
  undefine trk[l];
  trk[l].active := true;
  trk[l].requester := r;
  trk[l].op := op;
  trk[l].phase := T_SNOOP;
  trk[l].pending := 0;
  trk[l].fwd := false;
  trk[l].mem_read := false;
  trk[l].dirty := false;
  trk[l].not_fwd := false;
  trk[l].evicting := false;
  trk[l].acked := false;
  trk[l].coarse := false;
  if !r.io then
    a := r.id;
  end;

  w := find_way(l);
  if w < 0 & needs_way(op) then
    w := place_way(l);
    if dir[w].state != D_INV & dir[w].state != D_OTHER then
      create_victim(w);
    end;
    if op = OP_AMO then
      set_home(w, l);
      take_home_slot(l);
    elsif op = OP_WS then
      set_stash(w, l, head.target);
      trk[l].target := head.target;
    else
      set_owner(w, l, a);
      trk[l].grant := G_E;
    end;
    trk[l].mem_read := true;
    return;
  end;

  if w >= 0 then
    if dir[w].state = D_HOME & op != OP_WB then
      if hb[l].state != HB_VALID then
        error "home-owned lookup without a resident line";
      end;
      switch op
      case OP_AMO:
        execute(l, r);
        release(l);
      case OP_RO:
        send_io(l, H_COMPDATA);
        release(l);
      else
        trk[l].phase := T_RECALL;
      end;
      return;
    end;
  end;

  if w >= 0 then
    if dir[w].state = D_COARSE & op != OP_RS & op != OP_RO & op != OP_WB then
      trk[l].coarse := true;
      trk[l].groups := dir[w].groups;
    end;
  end;

  switch op
  case OP_AMO:
    trk[l].mem_read := true;
    switch dir[w].state
    case D_PTR, D_CNT, D_COARSE:
      snoop_sharers(w, l, no_exclusion(), trk[l].pending);
    case D_OWN:
      trk[l].owner := dir[w].owner;
      trk[l].pending := 1;
      send_snoop(dir[w].owner, l, SNP_INVD);
    else
      error "atomic lookup on an invalid way";
    end;
    set_home(w, l);
    take_home_slot(l);

  case OP_RS:
    switch dir[w].state
    case D_PTR, D_CNT, D_COARSE:
      add_sharer(w, a);
      trk[l].mem_read := true;
      trk[l].grant := G_S;
    case D_OWN:
      if dir[w].owner = a then
        trk[l].mem_read := true;
        trk[l].grant := G_E;
      else
        trk[l].owner := dir[w].owner;
        trk[l].fwd := true;
        trk[l].grant := G_S;
        trk[l].pending := 1;
        send_forward(dir[w].owner, l, SNP_FWDS, r);
        set_pointer(w, l, trk[l].owner);
        add_sharer(w, a);
      end;
    else
      error "lookup on an invalid way";
    end;

  case OP_RU, OP_UPG:
    trk[l].grant := G_E;
    switch dir[w].state
    case D_PTR:
      trk[l].mem_read := !(op = OP_UPG & listed(w, a));
      snoop_sharers(w, l, r, trk[l].pending);
      set_owner(w, l, a);
    case D_CNT, D_COARSE:
      trk[l].mem_read := true;
      snoop_sharers(w, l, r, trk[l].pending);
      set_owner(w, l, a);
    case D_OWN:
      if dir[w].owner = a then
        trk[l].mem_read := true;
      else
        trk[l].owner := dir[w].owner;
        trk[l].fwd := true;
        trk[l].pending := 1;
        send_forward(dir[w].owner, l, SNP_FWDU, r);
        set_owner(w, l, a);
      end;
    else
      error "lookup on an invalid way";
    end;

  case OP_WB:
    if w >= 0 then
      if dir[w].state = D_OWN then
        if dir[w].owner = a then
          clear_entry(w);
          trk[l].phase := T_DATA;
          send_ca(a, l, H_COMPDBID, G_I);
          return;
        end;
      end;
    end;
    send_ca(a, l, H_COMP, G_I);
    release(l);

  case OP_RO:
    trk[l].grant := G_I;
    if w >= 0 then
      if dir[w].state = D_OWN then
        trk[l].owner := dir[w].owner;
        trk[l].fwd := true;
        trk[l].pending := 1;
        send_forward(dir[w].owner, l, SNP_FWDO, r);
        return;
      end;
    end;
    trk[l].mem_read := true;

  case OP_WP:
    if w >= 0 then
      switch dir[w].state
      case D_PTR, D_CNT, D_COARSE:
        snoop_sharers(w, l, no_exclusion(), trk[l].pending);
      case D_OWN:
        send_snoop(dir[w].owner, l, SNP_INVD);
        trk[l].pending := 1;
      else
      end;
      clear_entry(w);
    end;

  -- Every holder is invalidated as for WritePartial, the target included,
  -- and the entry is offered to the target.
  case OP_WS:
    trk[l].target := head.target;
    switch dir[w].state
    case D_PTR, D_CNT, D_COARSE:
      snoop_sharers(w, l, no_exclusion(), trk[l].pending);
    case D_OWN:
      send_snoop(dir[w].owner, l, SNP_INVD);
      trk[l].pending := 1;
    else
      error "WriteStash lookup on an invalid way";
    end;
    set_stash(w, l, head.target);

  else
    error "lookup of an op without a tracker";
  end;
end;

function can_look_up(op: Op; l: Line): boolean;
begin
  return !trk[l].active & !vic[l].active
         & (find_way(l) >= 0 | !needs_way(op) | place_way(l) >= 0);
end;

-- A WriteStash goes on with its own rule, which may meet a read error.
procedure after_step(l: Line);
begin
  if ready(l) & trk[l].op != OP_WS then
    finish(l);
  end;
end;

-- Evicts take no tracker. They act on the current entry, locked or not.
procedure apply_evict(a: Ca; l: Line);
var
  w: WaySel;
begin
  evict[a][l] := false;
  w := find_way(l);
  if w >= 0 & !vic[l].active then
    remove_sharer(w, a);
  end;
  send_ca(a, l, H_COMP, G_I);
end;

-- SECOND LINE

-- The second line of the set is reduced to the ways it takes and frees. Its
-- miss replaces an unlocked entry of a modelled line exactly as a modelled
-- miss would, and its own victims never touch the modelled lines.
ruleset w: Way do

  rule "second line takes a way"
    dir[w].state = D_INV | (dir[w].state != D_OTHER & replaceable(w))
  ==>
    if dir[w].state != D_INV then
      create_victim(w);
    end;
    undefine dir[w];
    dir[w].state := D_OTHER;
  end;

  rule "second line frees its way"
    dir[w].state = D_OTHER
  ==>
    clear_entry(w);
  end;

end;

-- CACHING AGENT REQUESTS

function ca_requester(a: Ca): Requester;
var
  r: Requester;
begin
  r.io := false;
  r.id := a;
  return r;
end;

function io_requester(): Requester;
var
  r: Requester;
begin
  undefine r;
  r.io := true;
  return r;
end;

ruleset a: Ca; l: Line do

  rule "read shared"
    ca[a][l].state = CA_I
  ==>
    ca[a][l].state := CA_ISD;
    chain_push(l, ca_requester(a), OP_RS, false);
  end;

  rule "read unique"
    ca[a][l].state = CA_I
  ==>
    ca[a][l].state := CA_IMD;
    chain_push(l, ca_requester(a), OP_RU, false);
  end;

  rule "upgrade"
    ca[a][l].state = CA_S
  ==>
    ca[a][l].state := CA_SMA;
    chain_push(l, ca_requester(a), OP_UPG, false);
  end;

  rule "evict"
    ca[a][l].state = CA_S | ca[a][l].state = CA_E
  ==>
    if ca[a][l].state = CA_S then
      ca[a][l].state := CA_SEV;
    else
      ca[a][l].state := CA_EEV;
    end;
    evict[a][l] := true;
  end;

  rule "store"
    ca[a][l].state = CA_E | ca[a][l].state = CA_M
  ==>
    ca[a][l].state := CA_M;
    ca[a][l].data.hi := other_hi(ca[a][l].data.hi);
    latest[l].hi := ca[a][l].data.hi;
  end;

  rule "write back"
    ca[a][l].state = CA_M
  ==>
    ca[a][l].state := CA_MWB;
    chain_push(l, ca_requester(a), OP_WB, false);
  end;

  rule "atomic"
    CA_ATOMICS & ca[a][l].state = CA_I
  ==>
    ca[a][l].state := CA_AMO;
    amo_admit(ca_requester(a), l);
  end;

end;

-- I/O AGENT

-- Admission is folded into the request, so a WritePartial gets its tracker
-- and DBIDResp at once and may then wait for the line.
ruleset l: Line do

  rule "read once"
    READ_ONCE & io[l] = IO_IDLE
  ==>
    io[l] := IO_RO;
    chain_push(l, io_requester(), OP_RO, false);
  end;

  rule "write partial"
    WRITE_PARTIAL & io[l] = IO_IDLE
  ==>
    io[l] := IO_WP;
    chain_push(l, io_requester(), OP_WP, false);
    send_io(l, H_DBID);
  end;

  rule "I/O atomic"
    IO_ATOMICS & io[l] = IO_IDLE
  ==>
    io[l] := IO_AMO;
    amo_admit(io_requester(), l);
  end;

  rule "I/O agent takes DBIDResp"
    io_toag[l].msg != H_NONE & io[l] != IO_WS
  ==>
    if io[l] != IO_WP | io_toag[l].msg != H_DBID then
      error "I/O agent got an unexpected response";
    end;
    undefine io_toag[l];
    io_toag[l].msg := H_NONE;
    io[l] := IO_WPD;
    io_dhome[l].valid := true;
    io_dhome[l].full := false;
    io_dhome[l].data.lo := other_lo(latest[l].lo);
    after_step(l);
  end;

end;

ruleset l: Line; t: Ca do

  rule "write stash"
    WRITE_STASH & io[l] = IO_IDLE
  ==>
    io[l] := IO_WS;
    chain_push(l, io_requester(), OP_WS, false);
    chain[l].ent[chain[l].len - 1].target := t;
    send_io(l, H_DBID);
  end;

end;

-- A full write sends both lanes. The high lane's new value differs from the
-- latest one when the data leaves, which is all that symmetry can tell.
ruleset l: Line; full: boolean do

  rule "I/O agent takes the DBIDResp of a WriteStash"
    io_toag[l].msg != H_NONE & io[l] = IO_WS & (!full | STASH_FULL)
  ==>
    if io_toag[l].msg != H_DBID then
      error "WriteStash got an unexpected response before its data";
    end;
    undefine io_toag[l];
    io_toag[l].msg := H_NONE;
    io[l] := IO_WSD;
    undefine io_dhome[l];
    io_dhome[l].valid := true;
    io_dhome[l].full := full;
    io_dhome[l].data.lo := other_lo(latest[l].lo);
    if full then
      io_dhome[l].data.hi := other_hi(latest[l].hi);
    end;
  end;

end;

-- HOME

ruleset l: Line do

  -- The chain head looks the line up once the line is free. A queued atomic
  -- at the head issues without a lookup.
  rule "lookup"
    chain[l].len > 0 & !chain[l].ent[0].queued
    & can_look_up(chain[l].ent[0].op, l)
  ==>
  var
    head: Waiter;
  begin
    head := chain[l].ent[0];
    chain_pop(l);
    lookup(head, l);
    after_step(l);
  end;

  rule "engine issues a queued atomic"
    chain[l].len > 0 & chain[l].ent[0].queued & !trk[l].active & !vic[l].active
  ==>
  var
    head: Requester;
  begin
    head := chain[l].ent[0].r;
    chain_pop(l);
    execute(l, head);
  end;

  rule "copy and release"
    trk[l].active & trk[l].phase = T_RECALL
    & ((trk[l].op != OP_WP & trk[l].op != OP_WS) | io_dhome[l].valid)
  ==>
    recall(l);
  end;

  -- The engine replaces a resident line with no atomic queued and no tracker
  -- on it, for the second line's fill. The clear pass and the write-back are
  -- one step here. The window between them is in the pipeline model.
  rule "home buffer replacement"
    hb[l].state = HB_VALID & !queued_on(l) & !trk[l].active & !vic[l].active
  ==>
  var
    w: WaySel;
  begin
    w := find_way(l);
    if w < 0 then
      error "clear pass finds no entry";
    end;
    if dir[w].state != D_HOME then
      error "clear pass finds an entry that is not home owned";
    end;
    create_victim(w);
  end;

end;

-- CONFIGURATION

-- The mode is read only where an add overflows a full pointer entry. Every
-- entry keeps its kind, so counted and coarse entries coexist.
rule "OVERFLOW_MODE written"
  COARSE
==>
  overflow_mode := !overflow_mode;
end;

-- STASH AT THE HOME

-- The line is built from the writer's bytes over the dirty owner's data, over
-- memory, or alone when every byte is written. A failed merge read makes no
-- offer and the writer's bytes go to memory as a partial write.
procedure stash_offer(l: Line; fail: boolean);
var
  w: WaySel;
  line: Data;
  t: Ca;
begin
  w := find_way(l);
  if w < 0 then
    error "WriteStash without its stash-offered entry";
  end;
  if dir[w].state != D_STASH then
    error "WriteStash without its stash-offered entry";
  end;
  if fail then
    if mem[l].hi != latest[l].hi then
      error "partial write over stale memory";
    end;
    mem[l].lo := io_dhome[l].data.lo;
    latest[l].lo := io_dhome[l].data.lo;
    clear_entry(w);
    undefine io_dhome[l];
    io_dhome[l].valid := false;
    send_io(l, H_COMP);
    release(l);
    return;
  end;

  if io_dhome[l].full then
    line := io_dhome[l].data;
    latest[l] := line;
  else
    if trk[l].dirty then
      line := trk[l].buf;
    else
      line := mem[l];
    end;
    if line != latest[l] then
      error "stash merges under stale data";
    end;
    line.lo := io_dhome[l].data.lo;
    latest[l].lo := line.lo;
  end;
  undefine io_dhome[l];
  io_dhome[l].valid := false;
  send_io(l, H_COMP);

  t := trk[l].target;
  undefine trk[l];
  trk[l].active := true;
  trk[l].op := OP_WS;
  trk[l].phase := T_STASH;
  trk[l].target := t;
  trk[l].buf := line;
  send_snoop(t, l, SNP_STASH);
  held[t][l] := evicting(ca[t][l].state);
end;

-- Accept: CompData M from the tracker's line and the confirm pass, then the
-- target's CompAck. Decline: the free pass and the memory write.
procedure stash_answer(a: Ca; l: Line);
var
  w: WaySel;
  line: Data;
begin
  if a != trk[l].target then
    error "stash answer from an agent that was not offered the line";
  end;
  if srsp[a][l].has_data | srsp[a][l].forwarded then
    error "stash answer with data or a forward";
  end;
  w := find_way(l);
  if w < 0 then
    error "stash answer without a stash-offered entry";
  end;
  if dir[w].state != D_STASH | dir[w].owner != a then
    error "stash answer without a stash-offered entry";
  end;
  line := trk[l].buf;
  held[a][l] := false;
  if srsp[a][l].accept then
    send_ca(a, l, H_COMPDATA, G_M);
    toag[a][l].data := line;
    set_owner(w, l, a);
    undefine trk[l];
    trk[l].active := true;
    trk[l].requester.io := false;
    trk[l].requester.id := a;
    trk[l].op := OP_WS;
    trk[l].acked := false;
    trk[l].phase := T_ACK;
  else
    clear_entry(w);
    mem[l] := line;
    release(l);
  end;
end;

ruleset l: Line; fail: boolean do

  rule "stash line complete"
    ready(l) & trk[l].op = OP_WS
    & (!fail | (!trk[l].dirty & !io_dhome[l].full))
  ==>
    stash_offer(l, fail);
  end;

end;

ruleset a: Ca; l: Line do

  rule "evict applied"
    evict[a][l]
  ==>
    apply_evict(a, l);
  end;

  rule "snoop response at home"
    srsp[a][l].valid
  ==>
    if trk[l].active & trk[l].phase = T_STASH then
      stash_answer(a, l);
      undefine srsp[a][l];
      srsp[a][l].valid := false;
    elsif trk[l].active then
      if trk[l].phase != T_SNOOP | trk[l].pending = 0 then
        error "snoop response beyond the expected count";
      end;
      trk[l].pending := trk[l].pending - 1;
      if srsp[a][l].has_data then
        trk[l].dirty := true;
        trk[l].buf := srsp[a][l].data;
      end;
      if trk[l].fwd & !srsp[a][l].forwarded then
        trk[l].not_fwd := true;
      end;
      if srsp[a][l].evicting then
        trk[l].evicting := true;
      end;
      undefine srsp[a][l];
      srsp[a][l].valid := false;
      after_step(l);
    elsif vic[l].active then
      if vic[l].pending = 0 then
        error "victim snoop response beyond the expected count";
      end;
      vic[l].pending := vic[l].pending - 1;
      if srsp[a][l].has_data then
        vic[l].dirty := true;
        vic[l].buf := srsp[a][l].data;
      end;
      undefine srsp[a][l];
      srsp[a][l].valid := false;
      if vic[l].pending = 0 then
        if vic[l].dirty then
          mem[l] := vic[l].buf;
        end;
        undefine vic[l];
        vic[l].active := false;
      end;
    else
      error "snoop response with no tracker on the line";
    end;
  end;

  rule "CompAck at home"
    ack[a][l]
  ==>
    if !trk[l].active then
      error "CompAck with no tracker";
    end;
    if trk[l].requester.io | trk[l].acked then
      error "CompAck from the wrong agent";
    end;
    if trk[l].requester.id != a then
      error "CompAck from the wrong agent";
    end;
    ack[a][l] := false;
    trk[l].acked := true;
    if trk[l].phase = T_ACK then
      release(l);
    end;
  end;

  rule "write-back data at home"
    dhome[a][l].valid
  ==>
    if !trk[l].active then
      error "write-back data with no tracker";
    end;
    if trk[l].op != OP_WB | trk[l].phase != T_DATA then
      error "write-back data for the wrong tracker";
    end;
    if trk[l].requester.id != a then
      error "write-back data from the wrong agent";
    end;
    mem[l] := dhome[a][l].data;
    undefine dhome[a][l];
    dhome[a][l].valid := false;
    release(l);
  end;

end;


-- CACHING AGENT SNOOPS AND RESPONSES

procedure forward(a: Ca; l: Line; grant: Grant);
var
  r: Requester;
begin
  r.io := snp[a][l].fwd_io;
  if !r.io then
    r.id := snp[a][l].fwd_to;
  elsif ca[a][l].data != latest[l] then
    error "ReadOnce forwarded stale data";
  end;
  send_data(r, l, H_FWDDATA, grant, ca[a][l].data);
end;

ruleset a: Ca; l: Line do

  -- An agent with an Evict outstanding holds the snoop until the Evict's
  -- Comp, then answers from I. Only the forward below can happen earlier.
  rule "snoop at agent"
    snp[a][l].op != SNP_NONE & snp[a][l].op != SNP_STASH
    & ca[a][l].state != CA_SEV & ca[a][l].state != CA_EEV & ca[a][l].state != CA_EVF
  ==>
    switch ca[a][l].state
    case CA_I, CA_ISD, CA_IMD, CA_IMA, CA_AMO:
      send_resp(a, l, false, false);

    case CA_S:
      if snp[a][l].op != SNP_INV then
        error "forward or recall snoop to a sharer";
      end;
      drop(a, l, CA_I);
      send_resp(a, l, false, false);

    case CA_SMA:
      if snp[a][l].op != SNP_INV then
        error "forward or recall snoop to an upgrading sharer";
      end;
      drop(a, l, CA_IMA);
      send_resp(a, l, false, false);

    case CA_E:
      switch snp[a][l].op
      case SNP_FWDS:
        forward(a, l, G_S);
        ca[a][l].state := CA_S;
        send_resp(a, l, true, false);
      case SNP_FWDU:
        forward(a, l, G_E);
        drop(a, l, CA_I);
        send_resp(a, l, true, false);
      case SNP_FWDO:
        forward(a, l, G_I);
        send_resp(a, l, true, false);
      case SNP_INVD:
        drop(a, l, CA_I);
        send_resp(a, l, false, false);
      else
        error "SnpInv to an exclusive owner";
      end;

    case CA_M:
      switch snp[a][l].op
      case SNP_FWDS:
        forward(a, l, G_S);
        ca[a][l].state := CA_S;
        send_resp_data(a, l, true, false, ca[a][l].data);
      case SNP_FWDU:
        forward(a, l, G_M);
        drop(a, l, CA_I);
        send_resp(a, l, true, false);
      case SNP_FWDO:
        forward(a, l, G_I);
        send_resp(a, l, true, false);
      case SNP_INVD:
        send_resp_data(a, l, false, false, ca[a][l].data);
        drop(a, l, CA_I);
      else
        error "SnpInv to a dirty owner";
      end;

    -- The write-back buffer answers every snoop and keeps its data until
    -- the WriteBack's own response.
    case CA_MWB, CA_WBI:
      switch snp[a][l].op
      case SNP_FWDS:
        forward(a, l, G_S);
        send_resp_data(a, l, true, true, ca[a][l].data);
      case SNP_FWDU:
        forward(a, l, G_M);
        send_resp(a, l, true, true);
      case SNP_FWDO:
        forward(a, l, G_I);
        send_resp(a, l, true, true);
      case SNP_INVD:
        send_resp_data(a, l, false, true, ca[a][l].data);

      -- A broadcast or coarse job can reach an agent whose buffer was
      -- snooped already. It is no longer the owner, so it sends no data.
      case SNP_INV:
        if ca[a][l].state = CA_MWB then
          error "SnpInv to an owner with a WriteBack outstanding";
        end;
        send_resp(a, l, false, true);
      else
        error "snoop of an unknown kind";
      end;
      ca[a][l].state := CA_WBI;

    else
      error "snoop in an unknown state";
    end;
    undefine snp[a][l];
    snp[a][l].op := SNP_NONE;
  end;

  -- A broadcast or coarse job can reach an agent evicting from E once its
  -- Evict is applied. Before that the entry still names it as owner.
  rule "snoop unexpected while evicting"
    (ca[a][l].state = CA_SEV & snp[a][l].op != SNP_NONE & snp[a][l].op != SNP_INV
     & snp[a][l].op != SNP_STASH)
    | (ca[a][l].state = CA_EEV & snp[a][l].op = SNP_INV & evict[a][l])
    | (ca[a][l].state = CA_EVF & snp[a][l].op != SNP_NONE)
  ==>
    error "unexpected snoop to an evicting agent";
  end;

  rule "forward while evicting"
    ca[a][l].state = CA_EEV
    & (snp[a][l].op = SNP_FWDS | snp[a][l].op = SNP_FWDU | snp[a][l].op = SNP_FWDO)
  ==>
    switch snp[a][l].op
    case SNP_FWDS:
      forward(a, l, G_S);
    case SNP_FWDU:
      forward(a, l, G_E);
    else
      forward(a, l, G_I);
    end;
    drop(a, l, CA_EVF);
    undefine snp[a][l];
    snp[a][l].op := SNP_NONE;
  end;

  rule "response at agent"
    toag[a][l].msg != H_NONE
  ==>
    alias m: toag[a][l] do
    switch ca[a][l].state
    case CA_ISD:
      if m.msg = H_COMPDATA | m.msg = H_FWDDATA then
        if m.grant = G_S then
          ca[a][l].state := CA_S;
        elsif m.grant = G_E then
          ca[a][l].state := CA_E;
        else
          error "ReadShared granted I or M";
        end;
        ca[a][l].data := m.data;
        send_ack(a, l);
      else
        error "ReadShared got a response without data";
      end;

    case CA_IMD, CA_IMA, CA_SMA:
      if m.msg = H_COMPDATA | m.msg = H_FWDDATA then
        if m.grant = G_E then
          ca[a][l].state := CA_E;
        elsif m.grant = G_M then
          ca[a][l].state := CA_M;
        else
          error "unique request granted S or I";
        end;
        ca[a][l].data := m.data;
        send_ack(a, l);
      elsif m.msg = H_COMP & ca[a][l].state = CA_SMA & m.grant = G_E then
        ca[a][l].state := CA_E;
        send_ack(a, l);
      else
        error "unique request got an unexpected response";
      end;

    case CA_SEV, CA_EEV:
      if m.msg != H_COMP then
        error "Evict got an unexpected response";
      end;
      drop(a, l, CA_I);

    case CA_EVF:
      if m.msg != H_COMP then
        error "Evict got an unexpected response";
      end;
      drop(a, l, CA_I);
      send_resp(a, l, true, false);

    case CA_STA:
      if m.msg != H_COMPDATA | m.grant != G_M then
        error "accepted stash got an unexpected response";
      end;
      ca[a][l].state := CA_M;
      ca[a][l].data := m.data;
      send_ack(a, l);

    case CA_MWB, CA_WBI:
      if m.msg = H_COMPDBID then
        dhome[a][l].valid := true;
        dhome[a][l].data := ca[a][l].data;
      elsif m.msg != H_COMP then
        error "WriteBack got an unexpected response";
      end;
      drop(a, l, CA_I);

    else
      error "response with no request outstanding";
    end;
    end;
    undefine toag[a][l];
    toag[a][l].msg := H_NONE;
  end;

end;

-- A target with an Evict outstanding holds its answer until the Evict's
-- Comp, as for any snoop, and then answers from I. It may accept only from
-- I with nothing of the line outstanding, and declines whenever it has a
-- request of the line outstanding or cannot place the line. From the
-- accept to its CompAck it sends no request of the line, which CA_STA
-- enforces.
ruleset a: Ca; l: Line; accept: boolean do

  rule "stash offer at agent"
    snp[a][l].op = SNP_STASH & !evicting(ca[a][l].state)
    & (!accept | ca[a][l].state = CA_I)
  ==>
    switch ca[a][l].state
    case CA_S, CA_SMA, CA_E, CA_M, CA_MWB, CA_STA:
      error "line offered to an agent that holds it";
    else
    end;
    send_resp(a, l, false, false);
    srsp[a][l].accept := accept;
    if accept then
      ca[a][l].state := CA_STA;
    end;
    undefine snp[a][l];
    snp[a][l].op := SNP_NONE;
  end;

end;

-- START

-- Memory starts with any value, and any agent may be the one alone in the
-- last group. Every choice is the same up to symmetry.
ruleset lo: LoBit; hi: HiBit; alone: Ca do
startstate
  overflow_mode := false;
  for c: Ca do
    if COARSE & c = alone then
      group[c] := GROUP_COUNT - 1;
    else
      group[c] := 0;
    end;
  end;
  for w: Way do
    clear_entry(w);
  end;
  for l: Line do
    undefine trk[l];
    trk[l].active := false;
    undefine vic[l];
    vic[l].active := false;
    mem[l].lo := lo;
    mem[l].hi := hi;
    latest[l] := mem[l];
    undefine hb[l];
    hb[l].state := HB_NONE;
    undefine chain[l];
    chain[l].len := 0;
    io[l] := IO_IDLE;
    undefine io_dhome[l];
    io_dhome[l].valid := false;
    undefine io_toag[l];
    io_toag[l].msg := H_NONE;
    for c: Ca do
      undefine ca[c][l];
      ca[c][l].state := CA_I;
      evict[c][l] := false;
      undefine snp[c][l];
      snp[c][l].op := SNP_NONE;
      undefine srsp[c][l];
      srsp[c][l].valid := false;
      ack[c][l] := false;
      held[c][l] := false;
      undefine dhome[c][l];
      dhome[c][l].valid := false;
      undefine toag[c][l];
      toag[c][l].msg := H_NONE;
    end;
  end;
end;
end;

-- INVARIANTS

-- An evicting copy is dead once its Evict is applied, so it is left out.
-- Data it forwards before then is checked where it is installed.
function holds_copy(s: CaState): boolean;
begin
  return s = CA_S | s = CA_SMA | s = CA_E | s = CA_M | s = CA_MWB;
end;

function writer(s: CaState): boolean;
begin
  return s = CA_E | s = CA_M;
end;

function sharer(s: CaState): boolean;
begin
  return s = CA_S | s = CA_SMA;
end;

-- A line is quiet when no transaction, victim or message is in flight on it
-- and no agent has an Evict or WriteBack outstanding. Queued reads may wait.
function quiet(l: Line): boolean;
begin
  if trk[l].active | vic[l].active | io[l] = IO_WP | io[l] = IO_WPD
     | io[l] = IO_WS | io[l] = IO_WSD
     | hb[l].state = HB_FILL
     | io_toag[l].msg != H_NONE | io_dhome[l].valid then
    return false;
  end;
  for c: Ca do
    if snp[c][l].op != SNP_NONE | srsp[c][l].valid | ack[c][l]
       | dhome[c][l].valid | toag[c][l].msg != H_NONE then
      return false;
    end;
    switch ca[c][l].state
    case CA_SEV, CA_EEV, CA_EVF, CA_MWB, CA_WBI, CA_STA:
      return false;
    else
    end;
  end;
  return true;
end;

function directory_exact(l: Line): boolean;
var
  w: WaySel;
  holders: Count;
begin
  w := find_way(l);
  holders := 0;
  for c: Ca do
    if holds_copy(ca[c][l].state) then
      holders := holders + 1;
    end;
  end;
  if w < 0 then
    return holders = 0;
  end;
  switch dir[w].state
  case D_PTR:
    for c: Ca do
      if listed(w, c) != sharer(ca[c][l].state) | writer(ca[c][l].state) then
        return false;
      end;
    end;
    return true;
  case D_CNT, D_COARSE:
    for c: Ca do
      if writer(ca[c][l].state) then
        return false;
      end;
    end;
    return dir[w].count = holders;
  case D_OWN:
    return holders = 1 & writer(ca[dir[w].owner][l].state);
  case D_HOME:
    return holders = 0 & hb[l].state = HB_VALID;
  else
    return false;
  end;
end;

invariant "single writer or multiple readers"
  forall l: Line do
    forall a: Ca do
      writer(ca[a][l].state) ->
        forall b: Ca do
          b = a | !holds_copy(ca[b][l].state)
        end
    end
  end;

invariant "every copy holds the latest data"
  forall l: Line do
    forall a: Ca do
      holds_copy(ca[a][l].state) -> ca[a][l].data = latest[l]
    end
  end;

invariant "directory exact on a quiet line"
  forall l: Line do
    quiet(l) -> directory_exact(l)
  end;

invariant "victim and tracker never share a line"
  forall l: Line do
    !(trk[l].active & vic[l].active)
  end;

invariant "a victim line has no directory entry"
  forall l: Line do
    vic[l].active -> find_way(l) < 0
  end;

invariant "no copy beside the home buffer line"
  forall l: Line do
    hb[l].state = HB_VALID ->
      forall a: Ca do
        !holds_copy(ca[a][l].state)
      end
  end;

invariant "home buffer line holds the latest data"
  forall l: Line do
    hb[l].state = HB_VALID -> hb[l].data = latest[l]
  end;

function home_entry(l: Line): boolean;
var
  w: WaySel;
begin
  w := find_way(l);
  if w < 0 then
    return false;
  end;
  return dir[w].state = D_HOME;
end;

invariant "a home-owned entry has its home buffer line"
  forall l: Line do
    home_entry(l) -> hb[l].state != HB_NONE
  end;

invariant "a home buffer line has its entry"
  forall l: Line do
    hb[l].state != HB_NONE -> home_entry(l)
  end;

invariant "atomics queue only on a resident line"
  forall l: Line do
    queued_on(l) -> hb[l].state = HB_VALID
  end;

-- Every stale Evict of the target is applied before its invalidation is
-- answered, so none is left when the offer goes out.
invariant "no Evict of the target pending at the offer"
  forall l: Line do
    forall a: Ca do
      snp[a][l].op = SNP_STASH -> !evict[a][l]
    end
  end;

invariant "stash answer only after the target's Evict Comp"
  forall l: Line do
    forall a: Ca do
      trk[l].active & trk[l].phase = T_STASH & srsp[a][l].valid
      -> !evicting(ca[a][l].state)
    end
  end;

-- From the offer to the accept's CompData the target holds no copy, and
-- after an accept it waits in CA_STA.
function stash_target_clean(l: Line): boolean;
begin
  if !trk[l].active | trk[l].op != OP_WS then
    return true;
  end;
  switch trk[l].phase
  case T_STASH:
    return !holds_copy(ca[trk[l].target][l].state);
  case T_ACK:
    if toag[trk[l].requester.id][l].msg = H_COMPDATA then
      return ca[trk[l].requester.id][l].state = CA_STA;
    end;
    return true;
  else
    return true;
  end;
end;

invariant "no stashed line at the target before its CompData"
  forall l: Line do
    stash_target_clean(l)
  end;

invariant "counted or coarse entry never empty"
  forall w: Way do
    (dir[w].state = D_CNT | dir[w].state = D_COARSE) -> dir[w].count > 0
  end;

-- Checked in every state, not only on quiet lines. An agent whose Evict is
-- still to be applied is counted in the entry and needs its group too.
function holders_in_groups(l: Line): boolean;
var
  w: WaySel;
begin
  w := find_way(l);
  if w < 0 then
    return true;
  end;
  if dir[w].state != D_COARSE then
    return true;
  end;
  for c: Ca do
    if (holds_copy(ca[c][l].state) | evict[c][l]) & !dir[w].groups[group[c]] then
      return false;
    end;
  end;
  return true;
end;

invariant "every holder of a coarse line lies in a set group"
  forall l: Line do
    holders_in_groups(l)
  end;

liveness "every line drains"
  forall l: Line do
    !trk[l].active & !vic[l].active & chain[l].len = 0
    & forall a: Ca do
        !evict[a][l]
      end
  end;

-- COVERS

function chain_has(l: Line; op: Op): boolean;
begin
  for i: ChainPos do
    if i < chain[l].len then
      if chain[l].ent[i].op = op then
        return true;
      end;
    end;
  end;
  return false;
end;

-- an atomic queued behind a chained atomic, both behind a recall
function queued_behind_recall(l: Line): boolean;
begin
  if !trk[l].active then
    return false;
  end;
  if trk[l].phase != T_RECALL | trk[l].op = OP_WP then
    return false;
  end;
  for i: ChainPos do
    for j: ChainPos do
      if i < j & j < chain[l].len then
        if chain[l].ent[i].op = OP_AMO & !chain[l].ent[i].queued
           & chain[l].ent[j].queued then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function queued_count(l: Line): ChainLen;
var
  n: ChainLen;
begin
  n := 0;
  for i: ChainPos do
    if i < chain[l].len then
      if chain[l].ent[i].queued then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

cover "atomic queued behind a chained atomic and a recall"
  !CA_ATOMICS
  | exists l: Line do queued_behind_recall(l) end;

cover "three atomics queued on a resident line"
  !CA_ATOMICS
  | exists l: Line do queued_count(l) = 3 end;

cover "atomic fill with the dirty owner's data on its way"
  !CA_ATOMICS & !IO_ATOMICS
  | exists l: Line do
    trk[l].active & trk[l].op = OP_AMO
    & exists a: Ca do srsp[a][l].valid & srsp[a][l].has_data end
  end;

cover "broadcast victim with an atomic waiting"
  !CA_ATOMICS & !IO_ATOMICS
  | exists l: Line do
    vic[l].active & vic[l].pending = CA_COUNT & chain_has(l, OP_AMO)
  end;

cover "WritePartial waiting to merge into the home buffer line"
  !WRITE_PARTIAL
  | exists l: Line do
    trk[l].active & trk[l].phase = T_RECALL & trk[l].op = OP_WP & !io_dhome[l].valid
  end;

cover "WritePartial and a dirty owner's data both on their way"
  !WRITE_PARTIAL
  | exists l: Line do
    trk[l].active & trk[l].op = OP_WP & !io_dhome[l].valid
    & exists a: Ca do srsp[a][l].valid & srsp[a][l].has_data end
  end;

function stash_entry(l: Line; a: Ca): boolean;
var
  w: WaySel;
begin
  w := find_way(l);
  if w < 0 then
    return false;
  end;
  return dir[w].state = D_STASH & dir[w].owner = a;
end;

function offered(a: Ca; l: Line): boolean;
begin
  return snp[a][l].op = SNP_STASH;
end;

cover "stash accepted with its CompData on the way"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do ca[a][l].state = CA_STA end end;

cover "stale Evict from the target on a stash-offered entry"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do evict[a][l] & stash_entry(l, a) end end;

cover "offer to a target whose Evict Comp is on its way"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do
    offered(a, l) & (ca[a][l].state = CA_SEV | ca[a][l].state = CA_EEV)
  end end;

cover "stash accepted after a held answer"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do
    srsp[a][l].valid & srsp[a][l].accept & held[a][l]
  end end;

cover "stash declined after a held answer"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do
    srsp[a][l].valid & !srsp[a][l].accept & held[a][l]
  end end;

cover "offer to a target with its WriteBack outstanding"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do offered(a, l) & ca[a][l].state = CA_WBI end end;

cover "offer to a target whose own request waits behind the stash"
  !WRITE_STASH
  | exists l: Line do exists a: Ca do
    offered(a, l)
    & (ca[a][l].state = CA_ISD | ca[a][l].state = CA_IMD | ca[a][l].state = CA_AMO)
  end end;

cover "WriteStash waiting to merge into the home buffer line"
  !WRITE_STASH
  | exists l: Line do
    trk[l].active & trk[l].phase = T_RECALL & trk[l].op = OP_WS & !io_dhome[l].valid
  end;

cover "full-line WriteStash with a dirty owner's data on its way"
  !WRITE_STASH | !STASH_FULL
  | exists l: Line do
    trk[l].active & trk[l].op = OP_WS & trk[l].phase = T_SNOOP
    & io_dhome[l].valid & io_dhome[l].full
    & exists a: Ca do srsp[a][l].valid & srsp[a][l].has_data end
  end;

cover "WriteStash data and a dirty owner's data both on their way"
  !WRITE_STASH
  | exists l: Line do
    trk[l].active & trk[l].op = OP_WS & trk[l].phase = T_SNOOP & !io_dhome[l].valid
    & exists a: Ca do srsp[a][l].valid & srsp[a][l].has_data end
  end;

-- COARSE COVERS

function coarse_job(l: Line): boolean;
begin
  return trk[l].active & trk[l].phase = T_SNOOP & trk[l].pending > 0 & trk[l].coarse;
end;

function holds_nothing(s: CaState): boolean;
begin
  return s = CA_I | s = CA_ISD | s = CA_IMD | s = CA_IMA | s = CA_AMO;
end;

function entry_kind(l: Line): DirState;
var
  w: WaySel;
begin
  w := find_way(l);
  if w < 0 then
    return D_INV;
  end;
  return dir[w].state;
end;

cover "coarse snoop to a group member that holds nothing"
  !COARSE
  | exists l: Line do exists a: Ca do
    coarse_job(l) & snp[a][l].op = SNP_INV & holds_nothing(ca[a][l].state)
  end end;

cover "clean Evict crossing a coarse invalidation"
  !COARSE
  | exists l: Line do exists a: Ca do
    coarse_job(l) & snp[a][l].op = SNP_INV & ca[a][l].state = CA_SEV & evict[a][l]
  end end;

cover "ReadShared waiting behind a coarse invalidation"
  !COARSE
  | exists l: Line do exists a: Ca do
    coarse_job(l) & ca[a][l].state = CA_ISD & chain_has(l, OP_RS)
  end end;

cover "request from an agent in a clear group during a coarse invalidation"
  !COARSE | !CLEAR_GROUP
  | exists l: Line do exists a: Ca do
    coarse_job(l) & !trk[l].groups[group[a]]
    & (ca[a][l].state = CA_ISD | ca[a][l].state = CA_IMD | ca[a][l].state = CA_AMO)
  end end;

cover "Evict from an agent in a clear group during a coarse invalidation"
  !COARSE | !CLEAR_GROUP
  | exists l: Line do exists a: Ca do
    coarse_job(l) & !trk[l].groups[group[a]] & evicting(ca[a][l].state)
  end end;

cover "coarse entry with a clear group"
  !COARSE | !CLEAR_GROUP
  | exists w: Way do
    dir[w].state = D_COARSE & exists g: Group do !dir[w].groups[g] end
  end;

cover "Upgrade served as ReadUnique on a coarse entry"
  !COARSE
  | exists l: Line do
    coarse_job(l) & trk[l].op = OP_UPG
  end;

cover "atomic fill invalidating a coarse entry"
  !COARSE | (!CA_ATOMICS & !IO_ATOMICS)
  | exists l: Line do
    coarse_job(l) & trk[l].op = OP_AMO
  end;

cover "WritePartial invalidating a coarse entry"
  !COARSE | !WRITE_PARTIAL
  | exists l: Line do
    coarse_job(l) & trk[l].op = OP_WP
  end;

cover "WriteStash lookup invalidating a coarse entry"
  !COARSE | !WRITE_STASH
  | exists l: Line do
    coarse_job(l) & trk[l].op = OP_WS
  end;

cover "WriteStash lookup on a coarse entry with a clear group"
  !COARSE | !WRITE_STASH | !CLEAR_GROUP
  | exists l: Line do
    coarse_job(l) & trk[l].op = OP_WS & exists g: Group do !trk[l].groups[g] end
  end;

-- Both need an overflow beside a third agent, so one pointer.
cover "SnpInv to an agent evicting from E after its Evict was applied"
  PTR_COUNT + 2 > CA_COUNT
  | exists l: Line do exists a: Ca do
    snp[a][l].op = SNP_INV & ca[a][l].state = CA_EEV & !evict[a][l]
  end end;

cover "SnpInv to an agent whose write-back buffer was snooped"
  PTR_COUNT + 2 > CA_COUNT
  | exists l: Line do exists a: Ca do
    snp[a][l].op = SNP_INV & ca[a][l].state = CA_WBI
  end end;

cover "counted entry kept while the mode selects coarse"
  !COARSE
  | exists l: Line do entry_kind(l) = D_CNT & overflow_mode end;

cover "coarse entry kept while the mode selects counted"
  !COARSE
  | exists l: Line do entry_kind(l) = D_COARSE & !overflow_mode end;
