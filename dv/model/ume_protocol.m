-- Metadata protocol model

const
  -- Sizes
  PAGES : 2;
  LINES : 1;
  LEVELS : 2;
  ENTRIES : 2;
  CTR_LINES : 1;
  NODE_LINES : 1;
  SLOTS : 2;
  WB_SIZE : 2;
  UQ_SIZE : 2;
  OPS : 3;
  EXT : 1;
  MINOR_MAX : 3;
  INIT_MINOR : 0;
  MAJOR_MAX : 1;
  IDS : 1;
  RETRIES : 1;

  -- Features
  TREE : true;
  WRONG_KEY : false;
  PARTIAL : false;
  DN_ERRORS : 0;
  ENGINE_ERRORS : true;
  SCENARIO : 0;
  OVERFLOW_RACES : false;
  COPY_RACES : false;
  W_LATE : true;
  HOLD_W : false;
  FRESH_LINE0 : false;
  FIRST_PAGES_ONLY : false;
  UNEVEN_START : false;
  FORMAT_RACES : false;
  INIT : false;
  INIT_WHOLE : false;
  FIRST_INIT : false;
  CACHED_START : true;
  EDGE_RACES : false;

  -- Downstream channels. CREDITS 0 leaves reads without a slot limit.
  CHANNELS : 1;
  MAP : 0;
  CREDITS : 0;
  RESERVED : 1;
  BACKGROUND : 0;
  HOLD_BUSY : false;
  CHANNEL_RACES : false;
  HOLD_RACES : false;

  -- Rule switches. True, or the highest value, selects the rule the
  -- specification keeps.
  SNOOP_EXPECTED : true;
  BUSY_RULE : 4;
  OWED_ORDER : true;
  KEY_BEFORE_INC : true;
  COPY_AT_ALLOC : true;
  FETCH_AFTER_PARENT : 2;
  INSTALL_TOP_DOWN : true;
  WAIT_VERIFIED : true;
  DISCARD_AT_DONE : true;
  RETRY_LINE_READS : true;
  HOLD_PER_PAGE : true;
  INC_AFTER_W : true;
  CHAIN_RULE : 2;
  REENC_WAITS_ALL : true;
  KEEP_COPY : 2;
  INIT_REFUSE : true;
  MASTER_LINE : true;
  EXT_SHARED : true;
  LINE_IN_PLACE : true;
  EDGE_RETRY : true;
  EDGE_IN_WINDOW : true;
  RESERVE_PER_CHANNEL : true;

type
  Page : 0..PAGES-1;
  Line : 0..LINES-1;
  CLine : 0..(PAGES+1)/2-1;
  Half : 0..1;
  Level : 1..LEVELS;
  Pos : 1..LEVELS+1;
  Item : 0..(PAGES+1)/2+LEVELS-1;
  Major : 0..MAJOR_MAX;
  Minor : 0..MINOR_MAX;
  High : 0..MINOR_MAX/2;
  ExtIdx : 0..EXT-1;
  ExtCount : 0..EXT;
  Bit : 0..2*LINES-1;
  Cause : enum { OVF_NONE, OVF_LIMIT, OVF_FULL };
  Value : 0..OPS;
  Ver : 0..OPS+1;
  Ent : 0..ENTRIES-1;
  Count : 0..ENTRIES;
  Slot : 0..SLOTS-1;
  SlotCount : 0..SLOTS;
  CtrIdx : 0..CTR_LINES-1;
  NodeIdx : 0..NODE_LINES-1;
  WbIdx : 0..WB_SIZE-1;
  UqIdx : 0..UQ_SIZE-1;
  UqCount : 0..UQ_SIZE;
  Id : 0..IDS-1;
  Tries : 0..RETRIES;
  ErrCount : 0..DN_ERRORS;
  OpCount : 0..OPS;
  Chan : 0..CHANNELS-1;
  SlotUse : 0..CREDITS;
  BackCount : 0..BACKGROUND;
  PortIdx : 0..LEVELS-1;
  PortCount : 0..LEVELS;
  Tally : 0..ENTRIES+SLOTS+LEVELS+CREDITS+1;

  -- A counter line or a tree node. The fields of the counter line are kept
  -- flat, with written bit i of page h at h * LINES + i, because nested
  -- records multiply the size of the generated verifier.
  Meta : record
    ver : Ver;
    maj : array[Half] of Major;
    base : array[Half] of Minor;
    written : array[Bit] of boolean;
    xpage : array[ExtIdx] of Half;
    xline : array[ExtIdx] of Line;
    xhigh : array[ExtIdx] of High;
    ent : array[CLine] of Ver;
  end;

  Cipher : record
    val : Value;
    maj : Major;
    min : Minor;
  end;

  CtrState : enum { C_HOLD, C_CHAN, C_WAIT, C_BUSY, C_HAVE, C_REFUSED };
  DataState : enum { D_NONE, D_PEND, D_HAVE };
  WriteState : enum { W_NONE, W_PEND };

  Entry : record
    live : boolean;
    write : boolean;
    page : Page;
    line : Line;
    id : Id;
    age : Ent;
    val : Value;
    wrong_key : boolean;
    partial : boolean;
    cst : CtrState;
    maj : Major;
    min : Minor;
    omaj : Major;
    omin : Minor;
    old_copy : boolean;
    dst : DataState;
    data : Cipher;
    tag_valid : boolean;
    tag : Cipher;
    tries : Tries;
    verified : boolean;
    wst : WriteState;
    gv : boolean;
    wdata : boolean;
    held : boolean;
    held_for : Ent;
    prev : Value;
  end;

  Queue : record
    q : array[Ent] of Ent;
    n : Count;
  end;

  MshrState : enum { M_IDLE, M_WAIT, M_WALK, M_DRAIN, M_PARK };

  CtrLine : record
    valid : boolean;
    ctr : CLine;
    blk : Meta;
    dirty : boolean;
    gv : boolean;
  end;

  NodeLine : record
    valid : boolean;
    lvl : Level;
    node : Meta;
    dirty : boolean;
    gv : boolean;
  end;

  FetchState : enum { N_IDLE, N_NEED, N_PORT, N_PEND, N_HAVE };

  NodeFetch : record
    st : FetchState;
    node : Meta;
    exp : Ver;
    pok : boolean;
    checked : boolean;
    gv : boolean;
  end;

  WalkKind : enum { K_FREE, K_VERIFY, K_UPDATE };
  BlockState : enum { B_NEED, B_PORT, B_PEND, B_HAVE };

  Walk : record
    kind : WalkKind;
    ctr : CLine;
    bst : BlockState;
    blk : Meta;
    exp : Ver;
    pok : boolean;
    checked : boolean;
    gv : boolean;
    pos : Pos;
    mac : Ver;
    child : Item;
    hashing : boolean;
    uage : Slot;
  end;

  Update : record
    ctr : CLine;
    mac : Ver;
  end;

  WriteBack : record
    valid : boolean;
    item : Item;
    meta : Meta;
  end;

  Reach : enum { REACH_SNOOP, REACH_EVICT_RACE, REACH_EARLY_CHECK, REACH_MAC_WINDOW,
                 REACH_BUSY, REACH_PARK, REACH_DROP, REACH_KEY, REACH_RETRY, REACH_COPY,
                 REACH_CHANNEL_HELD, REACH_OWED, REACH_PASS, REACH_YOUNG_COPY,
                 REACH_HOLD, REACH_INIT_LATE, REACH_REBASE, REACH_LIMIT, REACH_FULL,
                 REACH_SHARED, REACH_EDGE, REACH_EDGE_FETCH, REACH_EDGE_ERROR,
                 REACH_EDGE_BUSY, REACH_EVICT_BUSY, REACH_RESERVED };

  ReencState : enum { R_IDLE, R_WAIT, R_NEXT, R_PEND, R_WRITE, R_WACK };

  Reenc : record
    st : ReencState;
    page : Page;
    skip : Line;
    omaj : Major;
    omin : array[Line] of Minor;
    nmaj : Major;
    line : Line;
    done : array[Line] of boolean;
    tries : Tries;
    data : Cipher;
    tag : Cipher;
    copy : Meta;
  end;

  InitState : enum { I_IDLE, I_WAIT, I_EDGE, I_STREAM, I_DONE };

  InitCmd : record
    st : InitState;
    first : Page;
    last : Page;
    maj : Major;
    edge : boolean;
    epage : Page;
    fetch : boolean;
    tries : Tries;
  end;

var
  ent : array[Ent] of Entry;
  chan : Queue;
  waiters : array[CLine] of Queue;
  owed : array[Page] of Queue;
  mshr : array[CLine] of MshrState;
  cc : array[CtrIdx] of CtrLine;
  nc : array[NodeIdx] of NodeLine;
  nm : array[Level] of NodeFetch;
  walk : array[Slot] of Walk;
  uq : array[UqIdx] of Update;
  uq_n : UqCount;
  wb : array[WbIdx] of WriteBack;
  re : Reenc;
  dmeta : array[Item] of Meta;
  droot : Ver;
  ddata : array[Page] of array[Line] of Cipher;
  tags : array[Page] of array[Line] of Cipher;
  locked : boolean;
  ops : OpCount;
  errs : ErrCount;
  init : InitCmd;
  mark : Major;

  -- Request ports of the walker and of the counter cache, oldest first,
  -- and the data reads that keep the parent's channel busy
  wport : array[PortIdx] of Level;
  wport_n : PortCount;
  cport : array[Slot] of Slot;
  cport_n : SlotCount;
  back : SlotUse;
  back_left : BackCount;

  -- Ghost state
  gmeta : array[Item] of Meta;
  latest : array[Page] of array[Line] of Value;
  used : array[Page] of array[Line] of array[Major] of array[Minor] of boolean;

-- Counter line format

function cl(p : Page) : CLine;
begin
  return p / 2;
end;

function hf(p : Page) : Half;
begin
  return p % 2;
end;

function in_window(c : CLine; h : Half) : boolean;
begin
  return 2 * c + h < PAGES;
end;

function ext_find(m : Meta; h : Half; l : Line) : ExtCount;
begin
  for x : ExtIdx do
    if m.xhigh[x] != 0 & m.xpage[x] = h & m.xline[x] = l then return x; end;
  end;
  return EXT;
end;

-- Find the lowest free extension entry the page may take. With an
-- extension owned by one page, a page may not take one while the other
-- page holds any.
function ext_free(m : Meta; h : Half) : ExtCount;
begin
  if !EXT_SHARED then
    for x : ExtIdx do
      if m.xhigh[x] != 0 & m.xpage[x] != h then return EXT; end;
    end;
  end;
  for x : ExtIdx do
    if m.xhigh[x] = 0 then return x; end;
  end;
  return EXT;
end;

function ext_any_free(m : Meta) : boolean;
begin
  return exists x : ExtIdx do m.xhigh[x] = 0 endexists;
end;

function delta_of(m : Meta; h : Half; l : Line) : Minor;
var x : ExtCount;
    d : Minor;
begin
  d := 0;
  if m.written[h * LINES + l] then d := 1; end;
  x := ext_find(m, h, l);
  if x != EXT then d := d + 2 * m.xhigh[x]; end;
  return d;
end;

function minor_of(m : Meta; h : Half; l : Line) : Minor;
begin
  return m.base[h] + delta_of(m, h, l);
end;

function cause_of(m : Meta; h : Half; l : Line) : Cause;
begin
  if minor_of(m, h, l) = MINOR_MAX then return OVF_LIMIT; end;
  if m.written[h * LINES + l] & ext_find(m, h, l) = EXT & ext_free(m, h) = EXT then
    return OVF_FULL;
  end;
  return OVF_NONE;
end;

procedure clear_ext(var m : Meta; x : ExtIdx);
begin
  m.xpage[x] := 0;
  m.xline[x] := 0;
  m.xhigh[x] := 0;
end;

procedure clear_page(var m : Meta; h : Half; maj : Major);
begin
  m.maj[h] := maj;
  m.base[h] := 0;
  for l : Line do
    m.written[h * LINES + l] := false;
  end;
  for x : ExtIdx do
    if m.xhigh[x] != 0 & m.xpage[x] = h then clear_ext(m, x); end;
  end;
end;

-- Step the delta of one line, then rebase the page when every delta is
-- at least one
procedure step_line(var m : Meta; h : Half; l : Line);
var x : ExtCount;
begin
  if !m.written[h * LINES + l] then
    m.written[h * LINES + l] := true;
  else
    m.written[h * LINES + l] := false;
    x := ext_find(m, h, l);
    if x = EXT then
      x := ext_free(m, h);
      m.xpage[x] := h;
      m.xline[x] := l;
    end;
    m.xhigh[x] := m.xhigh[x] + 1;
  end;

  if forall k : Line do delta_of(m, h, k) >= 1 endforall then
    m.base[h] := m.base[h] + 1;
    for k : Line do
      if m.written[h * LINES + k] then
        m.written[h * LINES + k] := false;
      else
        x := ext_find(m, h, k);
        m.written[h * LINES + k] := true;
        m.xhigh[x] := m.xhigh[x] - 1;
        if m.xhigh[x] = 0 then clear_ext(m, x); end;
      end;
    end;
  end;
end;

-- Give a line of page h the minor v at the start, taking the lowest free
-- extension entry for a delta of two or more
procedure start_minor(var m : Meta; h : Half; l : Line; v : Minor);
var x : ExtCount;
begin
  m.written[h * LINES + l] := (v - m.base[h]) % 2 = 1;
  if v - m.base[h] >= 2 then
    x := ext_free(m, h);
    if x = EXT then error "start state needs more extension entries"; end;
    m.xpage[x] := h;
    m.xline[x] := l;
    m.xhigh[x] := (v - m.base[h]) / 2;
  end;
end;

-- Minor of each line at the start
function first_minor(p : Page; l : Line) : Minor;
begin
  if UNEVEN_START then
    -- Page 0 at minors 2 and 0, page 1 at 1 and 0
    if l != 0 then return 0; end;
    if p = 0 then return 2; end;
    return 1;
  end;
  if FRESH_LINE0 & l = 0 then return 0; end;
  return INIT_MINOR;
end;

-- Queries

function live_count() : Count;
var n : Count;
begin
  n := 0;
  for e : Ent do
    if ent[e].live then n := n + 1; end;
  end;
  return n;
end;

function older(a : Ent; b : Ent) : boolean;
begin
  return ent[a].age < ent[b].age;
end;

function same_line(a : Ent; b : Ent) : boolean;
begin
  return ent[a].page = ent[b].page & ent[a].line = ent[b].line;
end;

-- Find an older write of the line that has not landed
function older_write_live(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if ent[o].write & ent[o].cst != C_REFUSED & same_line(o, e) & older(o, e) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Tell whether a read or partial write still needs the line as DRAM holds it
function needs_line(o : Ent) : boolean;
begin
  if !ent[o].live then return false; end;
  if ent[o].write & !ent[o].partial then return false; end;
  if ent[o].cst = C_REFUSED then return false; end;
  if WAIT_VERIFIED then return !ent[o].verified; end;
  return true;
end;

function write_may_land(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if same_line(o, e) & older(o, e) then
        if ent[o].write & ent[o].cst != C_REFUSED then return false; end;
        if !ent[o].write & needs_line(o) then return false; end;
      end;
    end;
  end;
  return true;
end;

-- Find an older entry on the page that waits to retry
function retry_waiting(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if ent[o].page = ent[e].page & ent[o].cst = C_BUSY & older(o, e) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Find an older held request that keeps e behind it, on its page only
-- when requests are held per page
function held_ahead(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if !isundefined(ent[o].cst) then
        if ent[o].cst = C_HOLD & older(o, e) & (!HOLD_PER_PAGE | ent[o].page = ent[e].page) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function busy_page(p : Page) : boolean;
begin
  return re.st != R_IDLE & re.page = p;
end;

-- Check that the older entries of the line that e must follow have been
-- answered. A read follows older writes, and a write follows every entry.
function chain_ready(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if same_line(o, e) & older(o, e) & (ent[e].write | ent[o].write)
         & ent[o].cst != C_HAVE & ent[o].cst != C_REFUSED then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Find an older entry of any page that still waits to send
function older_held(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if ent[o].cst = C_HOLD & older(o, e) then return true; end;
    end;
  end;
  return false;
end;

-- Find an older write of the page, on another line, still without its data
function passes_held_write(e : Ent) : boolean;
begin
  for o : Ent do
    if o != e & ent[o].live then
      if ent[o].write & !ent[o].wdata & ent[o].page = ent[e].page & older(o, e) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Tell whether a request may leave its entry for the counter cache
function may_send(e : Ent) : boolean;
begin
  if INC_AFTER_W then
    if ent[e].write & !ent[e].wdata then return false; end;
    if !COPY_AT_ALLOC & !ent[e].write & older_write_live(e) then return false; end;
    if CHAIN_RULE = 0 then return chain_ready(e) & !older_held(e); end;
    if CHAIN_RULE = 1 then return true; end;
    return chain_ready(e);
  end;
  return !(BUSY_RULE = 0 & busy_page(ent[e].page))
         & !(BUSY_RULE = 2 & retry_waiting(e))
         & !(BUSY_RULE = 4 & (busy_page(ent[e].page) | retry_waiting(e)))
         & !(!COPY_AT_ALLOC & !ent[e].write & older_write_live(e))
         & !held_ahead(e);
end;

-- Tell whether the master may hold the oldest unsent W beats until the
-- response to a new read of (p, l) with ID i. The master keeps the rule of
-- the specification, by line or, for the earlier rule, by page.
function master_may_hold(p : Page; l : Line; i : Id) : boolean;
begin
  for o : Ent do
    if ent[o].live then
      if ent[o].write & !ent[o].wdata then
        if ent[o].page = p & (ent[o].line = l | !MASTER_LINE) then return false; end;
        for r : Ent do
          if ent[r].live then
            if !ent[r].write & ent[r].id = i & older(o, r) & ent[r].page = ent[o].page
               & (ent[r].line = ent[o].line | !MASTER_LINE) then
              return false;
            end;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- Tell whether an entry needs its line from DRAM and has not asked yet
function wants_line(e : Ent) : boolean;
begin
  if !ent[e].live then return false; end;
  if ent[e].dst != D_NONE | older_write_live(e) then return false; end;
  if !ent[e].write then return ent[e].cst != C_BUSY; end;
  return ent[e].partial & ent[e].cst = C_HAVE & !ent[e].verified;
end;

function hold_target_exists() : boolean;
begin
  for o : Ent do
    if ent[o].live then
      if ent[o].write & !ent[o].wdata & !ent[o].held then return true; end;
    end;
  end;
  return false;
end;

-- Tell whether a command that refuses no write need not wait for an entry:
-- a write without its data, or an entry behind one on its line
function init_excepted(e : Ent) : boolean;
begin
  if ent[e].cst != C_HOLD then return false; end;
  for o : Ent do
    if ent[o].live then
      if ent[o].write & !ent[o].wdata & same_line(o, e) & (o = e | older(o, e)) then
        return true;
      end;
    end;
  end;
  return false;
end;

function in_region(p : Page) : boolean;
begin
  return init.first <= p & p <= init.last;
end;

function init_blocks(p : Page) : boolean;
begin
  return init.st != I_IDLE & init.st != I_DONE & in_region(p);
end;

-- Tell whether a region page shares its counter line with a page that keeps
-- its counters. The earlier rule also counted a page outside the window.
function is_edge(p : Page) : boolean;
var q : 0..PAGES;
begin
  q := 2 * cl(p) + 1 - hf(p);
  if q >= PAGES then return !EDGE_IN_WINDOW; end;
  return !in_region(q);
end;

-- Tell whether every window page of a counter line lies in the region
function line_in_region(c : CLine) : boolean;
begin
  for h : Half do
    if in_window(c, h) then
      if !in_region(2 * c + h) then return false; end;
      if is_edge(2 * c + h) then return false; end;
    end;
  end;
  return true;
end;

function line_touched(c : CLine) : boolean;
begin
  for h : Half do
    if in_window(c, h) then
      if in_region(2 * c + h) then return true; end;
    end;
  end;
  return false;
end;

function resident(c : CLine) : boolean;
begin
  for i : CtrIdx do
    if cc[i].valid then
      if cc[i].ctr = c then return true; end;
    end;
  end;
  return false;
end;

function ctr_index(c : CLine) : CtrIdx;
begin
  for i : CtrIdx do
    if cc[i].valid then
      if cc[i].ctr = c then return i; end;
    end;
  end;
  error "counter line not resident";
end;

function node_cached(k : Level) : boolean;
begin
  for i : NodeIdx do
    if nc[i].valid then
      if nc[i].lvl = k then return true; end;
    end;
  end;
  return false;
end;

function node_index(k : Level) : NodeIdx;
begin
  for i : NodeIdx do
    if nc[i].valid then
      if nc[i].lvl = k then return i; end;
    end;
  end;
  error "node not cached";
end;

function node_item(k : Level) : Item;
begin
  return (PAGES + 1) / 2 + k - 1;
end;

function wb_holds(it : Item) : boolean;
begin
  for b : WbIdx do
    if wb[b].valid then
      if wb[b].item = it then return true; end;
    end;
  end;
  return false;
end;

function wb_free() : boolean;
begin
  for b : WbIdx do
    if !wb[b].valid then return true; end;
  end;
  return false;
end;

-- Find an update walk, queued or running, that still carries the item's MAC
function mac_pending(it : Item) : boolean;
begin
  for u : UqIdx do
    if u < uq_n then
      if uq[u].ctr = it then return true; end;
    end;
  end;
  for s : Slot do
    if walk[s].kind = K_UPDATE then
      if walk[s].child = it then return true; end;
    end;
  end;
  return false;
end;

function fetch_allowed(it : Item) : boolean;
begin
  if wb_holds(it) then return false; end;
  if FETCH_AFTER_PARENT = 2 | (FETCH_AFTER_PARENT = 1 & it < (PAGES + 1) / 2) then
    return !mac_pending(it);
  end;
  return true;
end;

function update_count() : SlotCount;
var n : SlotCount;
begin
  n := 0;
  for s : Slot do
    if walk[s].kind = K_UPDATE then n := n + 1; end;
  end;
  return n;
end;

-- Check that every older update walk has written node k
function older_updates_past(s : Slot; k : Pos) : boolean;
begin
  for o : Slot do
    if o != s & walk[o].kind = K_UPDATE then
      if walk[o].uage < walk[s].uage & walk[o].pos <= k then return false; end;
    end;
  end;
  return true;
end;

function line_ok(d : Cipher; t : Cipher; maj : Major; min : Minor) : boolean;
begin
  return d.maj = maj & d.min = min & t.maj = maj & t.min = min & d.val = t.val;
end;

-- Check that the victim can leave now
function ctr_victim_ok(i : CtrIdx) : boolean;
begin
  if !cc[i].valid then return true; end;
  if mshr[cc[i].ctr] != M_IDLE then return false; end;
  if cc[i].dirty then return wb_free() & uq_n < UQ_SIZE; end;
  return true;
end;

function node_victim_ok(i : NodeIdx) : boolean;
begin
  if !nc[i].valid then return true; end;
  if nc[i].dirty then return wb_free(); end;
  return true;
end;

function can_serve(e : Ent) : boolean;
var i : CtrIdx;
begin
  if !ent[e].write | ent[e].wrong_key then return true; end;
  i := ctr_index(cl(ent[e].page));
  if cause_of(cc[i].blk, hf(ent[e].page), ent[e].line) != OVF_NONE then
    return re.st = R_IDLE;
  end;
  return true;
end;

-- Tell whether the counter cache can act on a request now
function can_take(e : Ent) : boolean;
var p : Page;
begin
  p := ent[e].page;
  if BUSY_RULE != 0 & busy_page(p) then return true; end;
  if BUSY_RULE = 4 & OWED_ORDER & owed[p].n > 0 then
    if owed[p].q[0] != e then return true; end;
  end;
  return mshr[cl(p)] != M_IDLE | !resident(cl(p)) | can_serve(e);
end;

function scenario_op(w : boolean; p : Page; l : Line; i : Id; bad : boolean; part : boolean) : boolean;
begin
  if SCENARIO = 0 then return true; end;
  -- Allocate three overflows with two reads of one ID between them
  if SCENARIO = 1 then
    if bad | part | l != 0 | i != 0 then return false; end;
    switch ops
      case 0: return w & p = 0;
      case 1: return !w & p = 0;
      case 2: return !w & p = 1;
      case 3: return w & p = 1;
      case 4: return w & p = 2;
    end;
  end;
  -- Write the two counter lines in turn and read the first, so that every
  -- miss after the first evicts a dirty line
  if SCENARIO = 2 then
    if bad | part | l != 0 | i != 0 then return false; end;
    switch ops
      case 0: return w & p = 2;
      case 1: return w & p = 0;
      case 2: return w & p = 2;
      case 3: return !w & p = 0;
    end;
  end;
  return false;
end;

-- Check that node k can take its expected MAC or fetch its parent
function parent_ready(k : Level) : boolean;
begin
  if k = LEVELS then return true; end;
  if node_cached(k + 1) then return true; end;
  return nm[k + 1].st = N_HAVE | nm[k + 1].st = N_IDLE;
end;

function at_rest() : boolean;
begin
  if ops != OPS | chan.n != 0 | uq_n != 0 | re.st != R_IDLE then return false; end;
  if init.st = I_WAIT | init.st = I_EDGE | init.st = I_STREAM then return false; end;
  if FIRST_INIT & init.st != I_DONE then return false; end;
  for e : Ent do
    if ent[e].live then return false; end;
  end;
  for s : Slot do
    if walk[s].kind != K_FREE then return false; end;
  end;
  for b : WbIdx do
    if wb[b].valid then return false; end;
  end;
  for k : Level do
    if nm[k].st != N_IDLE then return false; end;
  end;
  for c : CLine do
    if mshr[c] != M_IDLE then return false; end;
  end;
  return true;
end;

function ctr_meta(c : CLine) : Meta;
begin
  if resident(c) then return cc[ctr_index(c)].blk; end;
  return dmeta[c];
end;

function ctr_major(p : Page) : Major;
var m : Meta;
begin
  m := ctr_meta(cl(p));
  return m.maj[hf(p)];
end;

function ctr_minor(p : Page; l : Line) : Minor;
begin
  return minor_of(ctr_meta(cl(p)), hf(p), l);
end;

function node_version(k : Level) : Ver;
begin
  if node_cached(k) then return nc[node_index(k)].node.ver; end;
  return dmeta[node_item(k)].ver;
end;

function node_entry(k : Level; index : CLine) : Ver;
begin
  if node_cached(k) then return nc[node_index(k)].node.ent[index]; end;
  return dmeta[node_item(k)].ent[index];
end;

-- Downstream channels

-- Map each line to its channel. Map 0 puts the counter lines on channel 0
-- and their parent on channel 1, map 1 puts both on channel 1, and map 2
-- splits the counter lines so that line 0 and its parent differ and line 1
-- and its parent match. Level 2 lies on channel 0 and data lines alternate.
function data_channel(p : Page; l : Line) : Chan;
begin
  if CHANNELS = 1 then return 0; end;
  return (cl(p) + l + 1) % 2;
end;

function ctr_channel(c : CLine) : Chan;
begin
  if CHANNELS = 1 then return 0; end;
  switch MAP
    case 0: return 0;
    case 1: return 1;
  end;
  return c % 2;
end;

function node_channel(k : Level) : Chan;
begin
  if CHANNELS = 1 then return 0; end;
  if k = 1 then return 1; end;
  return 0;
end;

function eviction_pending() : boolean;
begin
  return uq_n > 0 | exists s : Slot do walk[s].kind = K_UPDATE endexists;
end;

-- Tell whether DRAM holds the data reads of the channel. The channel of
-- the counter lines' parent holds them while an eviction is in progress,
-- so that an eviction that waits for a data read is a deadlock.
function held_busy(c : Chan) : boolean;
begin
  return HOLD_BUSY & c = node_channel(1) & eviction_pending();
end;

function data_reads(c : Chan) : Tally;
var n : Tally;
begin
  n := 0;
  for e : Ent do
    if ent[e].live then
      if ent[e].dst = D_PEND & data_channel(ent[e].page, ent[e].line) = c then n := n + 1; end;
    end;
  end;
  if re.st = R_PEND then
    if data_channel(re.page, re.line) = c then n := n + 1; end;
  end;
  if c = node_channel(1) then n := n + back; end;
  return n;
end;

function meta_reads(c : Chan) : Tally;
var n : Tally;
begin
  n := 0;
  for s : Slot do
    if walk[s].kind = K_VERIFY then
      if walk[s].bst = B_PEND & ctr_channel(walk[s].ctr) = c then n := n + 1; end;
    end;
  end;
  for k : Level do
    if nm[k].st = N_PEND & node_channel(k) = c then n := n + 1; end;
  end;
  return n;
end;

-- Tell whether a read may take a slot of channel c. Data reads may not take
-- the reserved slots, counted per channel or, in the earlier rule, over
-- both channels together.
function slot_free(c : Chan; data : boolean) : boolean;
var total : Tally;
begin
  if CREDITS = 0 then return true; end;
  if data_reads(c) + meta_reads(c) >= CREDITS then return false; end;
  if !data then return true; end;
  if RESERVE_PER_CHANNEL then return data_reads(c) + RESERVED < CREDITS; end;
  total := 0;
  for d : Chan do
    total := total + data_reads(d);
  end;
  return total + RESERVED < CHANNELS * CREDITS;
end;

-- Tell whether a later request of a port waits behind a head that has no
-- slot on its channel while its own channel has one
function held_for(head : Chan; c : Chan) : boolean;
begin
  return head != c & !slot_free(head, false) & slot_free(c, false);
end;

function walker_holds() : boolean;
begin
  if wport_n < 2 then return false; end;
  return exists j : PortIdx do
    j > 0 & j < wport_n & held_for(node_channel(wport[0]), node_channel(wport[j]))
  endexists;
end;

function counter_cache_holds() : boolean;
begin
  if cport_n < 2 then return false; end;
  return exists j : Slot do
    j > 0 & j < cport_n
    & held_for(ctr_channel(walk[cport[0]].ctr), ctr_channel(walk[cport[j]].ctr))
  endexists;
end;

-- Tell whether an update walk's node fetch waits at the head of the
-- walker's port while data reads hold every slot they may take on its channel
function update_waits_behind_data() : boolean;
var k : Level;
    c : Chan;
begin
  if wport_n = 0 then return false; end;
  k := wport[0];
  c := node_channel(k);
  if slot_free(c, false) then return false; end;
  if data_reads(c) + RESERVED < CREDITS then return false; end;
  return exists s : Slot do
    walk[s].kind = K_UPDATE & walk[s].pos = k & !walk[s].hashing
  endexists;
end;

-- Actions

-- Mark the races the runs must reach
procedure reached(r : Reach; hit : boolean);
begin
  switch r
    case REACH_SNOOP: cover "an update overwrites a waiting expected MAC" hit;
    case REACH_EVICT_RACE: cover "a dirty counter eviction races a walk to its parent" hit;
    case REACH_EARLY_CHECK: cover "a node passes its own check before its parent" hit;
    case REACH_MAC_WINDOW: cover "a write-back lands before its MAC reaches the parent" hit;
    case REACH_BUSY: cover "a request reaches a page under re-encryption" hit;
    case REACH_PARK: cover "a request queues behind a parked one" hit;
    case REACH_DROP: cover "re-encryption ends under a fetched line without a copy" hit;
    case REACH_KEY: cover "a wrong-key increment is refused" hit;
    case REACH_RETRY: cover "a failed line read is retried" hit;
    case REACH_COPY: cover "a read takes its copy behind an unfinished older write" hit;
    case REACH_CHANNEL_HELD: cover "re-encryption ends with an overflow holding the channel" hit;
    case REACH_OWED: cover "a request passes an owed retry and is answered busy" hit;
    case REACH_PASS: cover "a request passes a write of its page without data" hit;
    case REACH_YOUNG_COPY: cover "re-encryption waits for a younger old copy" hit;
    case REACH_HOLD: cover "the master holds W beats until another response" hit;
    case REACH_INIT_LATE: cover "a write without data is refused by initialization" hit;
    case REACH_REBASE: cover "a page is rebased" hit;
    case REACH_LIMIT: cover "a page overflows at the minor limit" hit;
    case REACH_FULL: cover "a page overflows with every extension entry taken" hit;
    case REACH_SHARED: cover "the other page of a line under re-encryption is written" hit;
    case REACH_EDGE: cover "an edge page is rewritten in the counter cache" hit;
    case REACH_EDGE_FETCH: cover "an edge page is rewritten after a fetch of its line" hit;
    case REACH_EDGE_ERROR: cover "an edge fetch gets a downstream error" hit;
    case REACH_EDGE_BUSY: cover "an edge page is rewritten while the other page is re-encrypted" hit;
    case REACH_EVICT_BUSY: cover "a dirty counter line is evicted while data reads fill their share of its parent's channel" hit;
    case REACH_RESERVED: cover "an update walk's node fetch takes a reserved slot" hit;
  end;
end;

procedure encrypt(p : Page; l : Line; maj : Major; min : Minor);
begin
  if used[p][l][maj][min] then
    error "key and IV used twice";
  end;
  used[p][l][maj][min] := true;
end;

procedure need_node(k : Level);
begin
  nm[k].st := N_NEED;
  nm[k].checked := false;
  nm[k].pok := false;
  nm[k].gv := false;
end;

procedure push_chan(e : Ent);
begin
  chan.q[chan.n] := e;
  chan.n := chan.n + 1;
  ent[e].cst := C_CHAN;
end;

procedure pop_chan();
begin
  for j : Ent do
    if j + 1 < chan.n then chan.q[j] := chan.q[j + 1]; end;
  end;
  chan.n := chan.n - 1;
  undefine chan.q[chan.n];
end;

procedure push_waiter(p : CLine; e : Ent);
begin
  reached(REACH_PARK, mshr[p] = M_PARK & waiters[p].n > 0);
  waiters[p].q[waiters[p].n] := e;
  waiters[p].n := waiters[p].n + 1;
  ent[e].cst := C_WAIT;
end;

procedure pop_waiter(p : CLine);
begin
  for j : Ent do
    if j + 1 < waiters[p].n then waiters[p].q[j] := waiters[p].q[j + 1]; end;
  end;
  waiters[p].n := waiters[p].n - 1;
  undefine waiters[p].q[waiters[p].n];
end;

-- Record a busy answer once, in the order of first busy answers
procedure owe(p : Page; e : Ent);
begin
  for j : Ent do
    if j < owed[p].n then
      if owed[p].q[j] = e then return; end;
    end;
  end;
  owed[p].q[owed[p].n] := e;
  owed[p].n := owed[p].n + 1;
end;

-- Remove a served request from the owed list, wherever it stands
procedure drop_owed(p : Page; e : Ent);
var found : boolean;
begin
  found := false;
  for j : Ent do
    if j < owed[p].n then
      if owed[p].q[j] = e then found := true; end;
      if found & j + 1 < owed[p].n then owed[p].q[j] := owed[p].q[j + 1]; end;
    end;
  end;
  if found then
    owed[p].n := owed[p].n - 1;
    undefine owed[p].q[owed[p].n];
  end;
end;

procedure drop_line(e : Ent);
begin
  ent[e].dst := D_NONE;
  undefine ent[e].data;
  ent[e].tag_valid := false;
  undefine ent[e].tag;
end;

procedure retire(e : Ent);
begin
  for o : Ent do
    if ent[o].live & ent[o].age > ent[e].age then
      ent[o].age := ent[o].age - 1;
    end;
    if ent[o].live & ent[o].held then
      if ent[o].held_for = e then
        ent[o].held := false;
        undefine ent[o].held_for;
      end;
    end;
  end;
  undefine ent[e];
  ent[e].live := false;
end;

-- Refuse a write of a region under initialization, which then changes
-- nothing that later requests of its line expect
procedure init_refuse(e : Ent);
begin
  for o : Ent do
    if ent[o].live & o != e then
      if same_line(o, e) & older(e, o) then
        if !ent[o].write & ent[o].val = ent[e].val then ent[o].val := ent[e].prev; end;
        if ent[o].write & ent[o].prev = ent[e].val then ent[o].prev := ent[e].prev; end;
      end;
    end;
  end;
  if latest[ent[e].page][ent[e].line] = ent[e].val then
    latest[ent[e].page][ent[e].line] := ent[e].prev;
  end;
  ent[e].cst := C_REFUSED;
end;

procedure busy_answer(e : Ent);
begin
  assert ent[e].cst = C_CHAN | ent[e].cst = C_WAIT "busy answer not expected";
  ent[e].cst := C_BUSY;
  drop_line(e);
end;

procedure start_reenc(e : Ent; i : CtrIdx);
var gave : array[Ent] of boolean;
begin
  re.st := R_WAIT;
  re.page := ent[e].page;
  re.skip := ent[e].line;
  re.omaj := cc[i].blk.maj[hf(ent[e].page)];
  for l : Line do
    re.omin[l] := minor_of(cc[i].blk, hf(ent[e].page), l);
    re.done[l] := false;
  end;
  re.nmaj := re.omaj + 1;
  re.tries := 0;
  for o : Ent do
    gave[o] := false;
    if ent[o].live & o != e then
      if ent[o].page = ent[e].page & ent[o].cst = C_HAVE then
        if KEEP_COPY < 2 & ent[o].write & !ent[o].wdata then
          -- Give up the copy and ask again after re-encryption
          gave[o] := true;
          ent[o].cst := C_BUSY;
          drop_line(o);
        elsif REENC_WAITS_ALL | older(o, e) then
          reached(REACH_YOUNG_COPY, older(e, o));
          ent[o].old_copy := true;
        end;
      end;
    end;
  end;

  -- Put back the minor of each given-up line, from its oldest given-up write
  if KEEP_COPY = 1 then
    for o : Ent do
      if gave[o] & !(exists g : Ent do gave[g] & same_line(g, o) & older(g, o) endexists) then
        re.omin[ent[o].line] := ent[o].omin;
      end;
    end;
  end;
end;

-- Answer one request from a resident counter line
procedure serve(e : Ent);
var i : CtrIdx;
    p : Page;
    c : CLine;
    h : Half;
    l : Line;
    cause : Cause;
    before : Meta;
begin
  assert ent[e].cst = C_CHAN | ent[e].cst = C_WAIT "counter answer not expected";
  p := ent[e].page;
  c := cl(p);
  h := hf(p);
  l := ent[e].line;
  i := ctr_index(c);
  ent[e].gv := cc[i].gv;
  if !ent[e].write then
    reached(REACH_COPY, older_write_live(e));
    ent[e].cst := C_HAVE;
    ent[e].maj := cc[i].blk.maj[h];
    ent[e].min := minor_of(cc[i].blk, h, l);
  elsif ent[e].wrong_key then
    if !KEY_BEFORE_INC & cause_of(cc[i].blk, h, l) = OVF_NONE then
      step_line(cc[i].blk, h, l);
      cc[i].blk.ver := cc[i].blk.ver + 1;
      cc[i].dirty := true;
      gmeta[c] := cc[i].blk;
    end;
    reached(REACH_KEY, true);
    ent[e].cst := C_REFUSED;
  else
    ent[e].cst := C_HAVE;
    ent[e].omaj := cc[i].blk.maj[h];
    ent[e].omin := minor_of(cc[i].blk, h, l);
    if in_window(c, 1 - h) then reached(REACH_SHARED, busy_page(2 * c + 1 - h)); end;
    before := cc[i].blk;
    cause := cause_of(cc[i].blk, h, l);

    -- Bump the major on overflow. The overflowing write itself takes minor 0.
    if cause != OVF_NONE then
      assert re.st = R_IDLE "overflow while the engine is busy";
      if cause = OVF_FULL & ext_any_free(cc[i].blk) then
        error "page overflows with a free extension entry";
      end;
      reached(REACH_LIMIT, cause = OVF_LIMIT);
      reached(REACH_FULL, cause = OVF_FULL);
      if cc[i].blk.maj[h] = MAJOR_MAX then error "major bound of the model reached"; end;
      start_reenc(e, i);
      clear_page(cc[i].blk, h, cc[i].blk.maj[h] + 1);
      if INIT & cc[i].blk.maj[h] > mark then mark := cc[i].blk.maj[h]; end;
      if !LINE_IN_PLACE then re.copy := cc[i].blk; end;
    else
      step_line(cc[i].blk, h, l);
      reached(REACH_REBASE, cc[i].blk.base[h] != before.base[h]);

      -- Check that the step moved this minor alone
      if minor_of(cc[i].blk, h, l) != ent[e].omin + 1 then
        error "increment did not step the minor by one";
      end;
      for k : Line do
        if k != l & minor_of(cc[i].blk, h, k) != minor_of(before, h, k) then
          error "increment changed another minor";
        end;
      end;
    end;
    if in_window(c, 1 - h) then
      for k : Line do
        if minor_of(cc[i].blk, 1 - h, k) != minor_of(before, 1 - h, k)
           | cc[i].blk.maj[1 - h] != before.maj[1 - h] then
          error "increment changed the other page";
        end;
      end;
    end;
    cc[i].blk.ver := cc[i].blk.ver + 1;
    cc[i].dirty := true;
    gmeta[c] := cc[i].blk;
    ent[e].maj := cc[i].blk.maj[h];
    ent[e].min := minor_of(cc[i].blk, h, l);
  end;
end;

-- Write back a dirty victim and queue its update walk
procedure evict_ctr(i : CtrIdx);
var placed : boolean;
begin
  if cc[i].valid & cc[i].dirty then
    placed := false;
    for b : WbIdx do
      if !placed & !wb[b].valid then
        wb[b].valid := true;
        wb[b].item := cc[i].ctr;
        wb[b].meta := cc[i].blk;
        placed := true;
      end;
    end;
    uq[uq_n].ctr := cc[i].ctr;
    uq[uq_n].mac := cc[i].blk.ver;
    uq_n := uq_n + 1;
  end;
  undefine cc[i];
  cc[i].valid := false;
end;

procedure evict_node(i : NodeIdx);
var placed : boolean;
begin
  if nc[i].valid & nc[i].dirty then
    placed := false;
    for b : WbIdx do
      if !placed & !wb[b].valid then
        wb[b].valid := true;
        wb[b].item := node_item(nc[i].lvl);
        wb[b].meta := nc[i].node;
        placed := true;
      end;
    end;
  end;
  undefine nc[i];
  nc[i].valid := false;
end;

procedure snoop(k : Pos; index : CLine; mac : Ver);
begin
  if !SNOOP_EXPECTED then return; end;
  if k = 1 then
    for s : Slot do
      if walk[s].kind = K_VERIFY then
        if walk[s].ctr = index & !isundefined(walk[s].exp) & !walk[s].checked then
          reached(REACH_SNOOP, walk[s].exp != mac);
          walk[s].exp := mac;
        end;
      end;
    end;
  else
    if nm[k - 1].st != N_IDLE then
      if !isundefined(nm[k - 1].exp) & !nm[k - 1].checked then
        reached(REACH_SNOOP, nm[k - 1].exp != mac);
        nm[k - 1].exp := mac;
      end;
    end;
  end;
end;

procedure reenc_done();
var p : Page;
    i : CtrIdx;
begin
  p := re.page;
  if chan.n > 0 then
    reached(REACH_CHANNEL_HELD, ent[chan.q[0]].write & ent[chan.q[0]].page != p
                                & !ent[chan.q[0]].wrong_key & resident(cl(ent[chan.q[0]].page)));
  end;

  -- Write back the line as the overflow left it, for the earlier rule
  if !LINE_IN_PLACE & resident(cl(p)) then
    i := ctr_index(cl(p));
    cc[i].blk := re.copy;
    cc[i].blk.ver := gmeta[cl(p)].ver + 1;
    cc[i].dirty := true;
    gmeta[cl(p)] := cc[i].blk;
  end;
  undefine re;
  re.st := R_IDLE;
  -- Drop lines fetched without a copy, since they may predate the rewrite
  for e : Ent do
    if ent[e].live then
      ent[e].old_copy := false;
      if DISCARD_AT_DONE & ent[e].page = p & ent[e].cst != C_HAVE & ent[e].cst != C_REFUSED then
        reached(REACH_DROP, ent[e].dst != D_NONE);
        drop_line(e);
      end;
    end;
  end;
  if BUSY_RULE = 1 | BUSY_RULE = 2 then
    for a0 : Ent do
      for e : Ent do
        if ent[e].live then
          if ent[e].age = a0 & ent[e].cst = C_BUSY then push_chan(e); end;
        end;
      end;
    end;
  end;
  if mshr[cl(p)] = M_PARK then
    if resident(cl(p)) then mshr[cl(p)] := M_DRAIN; else mshr[cl(p)] := M_WAIT; end;
  end;
end;

procedure lock_engine();
begin
  locked := true;
end;

-- Start

startstate
begin
  for e : Ent do
    undefine ent[e];
    ent[e].live := false;
  end;
  undefine chan;
  chan.n := 0;
  for c : CLine do
    undefine waiters[c];
    waiters[c].n := 0;
    mshr[c] := M_IDLE;
  end;
  for p : Page do
    undefine owed[p];
    owed[p].n := 0;
  end;
  for k : Level do
    undefine nm[k];
    nm[k].st := N_IDLE;
  end;
  for s : Slot do
    undefine walk[s];
    walk[s].kind := K_FREE;
  end;
  undefine uq;
  uq_n := 0;
  for b : WbIdx do
    undefine wb[b];
    wb[b].valid := false;
  end;
  undefine re;
  re.st := R_IDLE;
  undefine init;
  init.st := I_IDLE;
  undefine wport;
  wport_n := 0;
  undefine cport;
  cport_n := 0;
  back := 0;
  back_left := BACKGROUND;
  mark := 0;
  locked := false;
  ops := 0;
  errs := 0;

  -- Initialize the window
  for it : Item do
    undefine dmeta[it];
    dmeta[it].ver := 0;
    if it < (PAGES + 1) / 2 then
      for x : ExtIdx do
        clear_ext(dmeta[it], x);
      end;
      for h : Half do
        clear_page(dmeta[it], h, 0);
        if in_window(it, h) then
          dmeta[it].base[h] := MINOR_MAX;
          for l : Line do
            if first_minor(2 * it + h, l) < dmeta[it].base[h] then
              dmeta[it].base[h] := first_minor(2 * it + h, l);
            end;
          end;
          for l : Line do
            start_minor(dmeta[it], h, l, first_minor(2 * it + h, l));
          end;
        end;
      end;
    elsif it = (PAGES + 1) / 2 then
      for c : CLine do
        dmeta[it].ent[c] := 0;
      end;
    else
      dmeta[it].ent[0] := 0;
    end;
    gmeta[it] := dmeta[it];

    -- Leave the counter lines unwritten before the first command
    if FIRST_INIT & it < (PAGES + 1) / 2 then dmeta[it].ver := OPS + 1; end;
  end;
  droot := 0;
  for p : Page do
    for l : Line do
      ddata[p][l].val := 0;
      ddata[p][l].maj := 0;
      ddata[p][l].min := first_minor(p, l);
      tags[p][l] := ddata[p][l];
      latest[p][l] := 0;
      for j : Major do
        for m : Minor do
          used[p][l][j][m] := false;
        end;
      end;
      used[p][l][0][first_minor(p, l)] := true;
    end;
  end;

  -- Count the races a configuration cannot have as reached
  if !TREE then
    reached(REACH_SNOOP, true);
    reached(REACH_EVICT_RACE, true);
    reached(REACH_EARLY_CHECK, true);
    reached(REACH_MAC_WINDOW, true);
  end;
  if !OVERFLOW_RACES then
    reached(REACH_BUSY, true);
    reached(REACH_PARK, true);
    reached(REACH_DROP, true);
    reached(REACH_OWED, true);
  end;
  if BUSY_RULE != 3 then reached(REACH_PARK, true); end;
  if BUSY_RULE != 4 | !OWED_ORDER then reached(REACH_OWED, true); end;
  if !WRONG_KEY then reached(REACH_KEY, true); end;
  if DN_ERRORS = 0 | (!ENGINE_ERRORS & !PARTIAL) then reached(REACH_RETRY, true); end;
  if !COPY_RACES then reached(REACH_COPY, true); end;
  if SCENARIO != 1 then reached(REACH_CHANNEL_HELD, true); end;
  if !W_LATE | !INC_AFTER_W | LINES = 1 then reached(REACH_PASS, true); end;
  if !OVERFLOW_RACES | !W_LATE | !INC_AFTER_W then reached(REACH_YOUNG_COPY, true); end;
  if !HOLD_W then reached(REACH_HOLD, true); end;
  if !INIT | !HOLD_W then reached(REACH_INIT_LATE, true); end;
  if !FORMAT_RACES then
    reached(REACH_REBASE, true);
    reached(REACH_FULL, true);
    reached(REACH_SHARED, true);
  end;
  if !OVERFLOW_RACES then reached(REACH_LIMIT, true); end;
  if !EDGE_RACES then
    reached(REACH_EDGE, true);
    reached(REACH_EDGE_FETCH, true);
    reached(REACH_EDGE_BUSY, true);
  end;
  if !EDGE_RACES | DN_ERRORS = 0 then reached(REACH_EDGE_ERROR, true); end;
  if !CHANNEL_RACES then
    reached(REACH_EVICT_BUSY, true);
    reached(REACH_RESERVED, true);
  end;

  -- Keep every counter line cached when the tree is left out
  for i : CtrIdx do
    undefine cc[i];
    cc[i].valid := false;
  end;
  if !TREE & CACHED_START then
    for c : CLine do
      cc[c].valid := true;
      cc[c].ctr := c;
      cc[c].blk := dmeta[c];
      cc[c].dirty := false;
      cc[c].gv := true;
    end;
  end;
  for i : NodeIdx do
    undefine nc[i];
    nc[i].valid := false;
  end;
end;

-- Upstream requests

ruleset w : boolean; p : Page; l : Line; i : Id; bad : boolean; part : boolean; h : boolean do
  rule "tracker allocates"
    !locked & ops < OPS & live_count() < ENTRIES & (!FIRST_INIT | init.st = I_DONE)
    & (!FIRST_PAGES_ONLY | hf(p) = 0)
    & (WRONG_KEY | !bad) & (PARTIAL | !part) & (w | (!bad & !part)) & !(bad & part)
    & scenario_op(w, p, l, i, bad, part)
    & (!h | (HOLD_W & !w & hold_target_exists() & master_may_hold(p, l, i)))
  ==>
  var e : Ent;
      found : boolean;
      held : boolean;
  begin
    found := false;
    for f : Ent do
      if !found & !ent[f].live then
        e := f;
        found := true;
      end;
    end;
    ops := ops + 1;
    ent[e].live := true;
    ent[e].write := w;
    ent[e].page := p;
    ent[e].line := l;
    ent[e].id := i;
    ent[e].age := live_count() - 1;
    ent[e].wrong_key := bad;
    ent[e].partial := part;
    ent[e].old_copy := false;
    ent[e].dst := D_NONE;
    ent[e].tag_valid := false;
    ent[e].tries := 0;
    ent[e].verified := false;
    ent[e].wst := W_NONE;
    ent[e].wdata := !w | !W_LATE;
    ent[e].held := false;
    if w then
      ent[e].val := ops;
      if INIT then ent[e].prev := latest[p][l]; end;
      if !bad & !(INIT & init_blocks(p)) then latest[p][l] := ops; end;
    else
      ent[e].val := latest[p][l];
    end;

    -- Let the master hold the oldest unsent W beats until this read returns
    if h then
      held := false;
      for a0 : Ent do
        for o : Ent do
          if !held & ent[o].live & o != e then
            if ent[o].age = a0 & ent[o].write & !ent[o].wdata & !ent[o].held then
              ent[o].held := true;
              ent[o].held_for := e;
              held := true;
            end;
          end;
        end;
      end;
      reached(REACH_HOLD, true);
    end;

    if INIT & init_blocks(p) then
      ent[e].cst := C_REFUSED;
    elsif INC_AFTER_W then
      if may_send(e) then
        push_chan(e);
        reached(REACH_PASS, passes_held_write(e));
      else
        ent[e].cst := C_HOLD;
      end;
    elsif BUSY_RULE = 0 & busy_page(p) then
      ent[e].cst := C_HOLD;
    elsif BUSY_RULE = 2 & retry_waiting(e) then
      ent[e].cst := C_HOLD;
    elsif BUSY_RULE = 4
          & (busy_page(p) | retry_waiting(e) | (COPY_AT_ALLOC & held_ahead(e))) then
      ent[e].cst := C_HOLD;
    elsif !COPY_AT_ALLOC & !w & older_write_live(e) then
      ent[e].cst := C_HOLD;
    else
      push_chan(e);
    end;
  end;
end;

ruleset e : Ent do
  -- Send held requests in allocation order, per page where held per page
  rule "tracker sends a held request"
    ent[e].live & ent[e].cst = C_HOLD & !locked & may_send(e)
  ==>
  begin
    push_chan(e);
    reached(REACH_PASS, passes_held_write(e));
  end;

  -- Send W beats in AW order, unless the master holds them for a response
  rule "master sends the W beats"
    ent[e].live & !locked & ent[e].write & !ent[e].wdata & !ent[e].held
    & !(exists o : Ent do ent[o].live & ent[o].write & !ent[o].wdata & older(o, e) endexists)
  ==>
  begin
    ent[e].wdata := true;
  end;

  -- Ask again once the page is no longer busy, in any order among the retries
  rule "tracker retries a busy request"
    BUSY_RULE = 4 & ent[e].live & !locked & ent[e].cst = C_BUSY & !busy_page(ent[e].page)
  ==>
  begin
    push_chan(e);
  end;

  -- Pick the oldest line read of each channel
  rule "tracker reads the line"
    wants_line(e) & !locked
    & (CREDITS = 0
       | (slot_free(data_channel(ent[e].page, ent[e].line), true)
          & !(exists o : Ent do o != e & wants_line(o) & older(o, e)
              & data_channel(ent[o].page, ent[o].line) = data_channel(ent[e].page, ent[e].line)
              endexists)))
  ==>
  begin
    ent[e].dst := D_PEND;
  end;

  rule "DRAM returns the line"
    ent[e].live & !locked & ent[e].dst = D_PEND
    & !held_busy(data_channel(ent[e].page, ent[e].line))
  ==>
  begin
    ent[e].data := ddata[ent[e].page][ent[e].line];
    ent[e].dst := D_HAVE;
  end;

  -- Fail only reads whose counters have already moved
  rule "DRAM fails the line read"
    ent[e].live & !locked & ent[e].dst = D_PEND & ent[e].write & errs < DN_ERRORS
    & !held_busy(data_channel(ent[e].page, ent[e].line))
  ==>
  begin
    errs := errs + 1;
    reached(REACH_RETRY, true);
    if RETRY_LINE_READS then
      if ent[e].tries < RETRIES then
        ent[e].tries := ent[e].tries + 1;
      else
        lock_engine();
      end;
    else
      retire(e);
    end;
  end;

  rule "MAC cache returns the tag"
    ent[e].live & !locked & ent[e].dst != D_NONE & !ent[e].tag_valid
  ==>
  begin
    ent[e].tag := tags[ent[e].page][ent[e].line];
    ent[e].tag_valid := true;
  end;

  rule "tracker checks the tag"
    ent[e].live & !locked & ent[e].cst = C_HAVE & ent[e].dst = D_HAVE & ent[e].tag_valid
    & !ent[e].verified
  ==>
  var maj : Major;
      min : Minor;
  begin
    if ent[e].write then
      maj := ent[e].omaj;
      min := ent[e].omin;
    else
      maj := ent[e].maj;
      min := ent[e].min;
    end;
    if !line_ok(ent[e].data, ent[e].tag, maj, min) then
      error "false mismatch on a data tag";
    end;
    if !ent[e].write & ent[e].data.val != ent[e].val then
      error "stale data accepted";
    end;
    ent[e].verified := true;
  end;

  rule "tracker returns read data"
    ent[e].live & !locked & !ent[e].write & ent[e].verified
    & !(exists o : Ent do ent[o].live & o != e & !ent[o].write & ent[o].id = ent[e].id
        & older(o, e) endexists)
  ==>
  begin
    if !ent[e].gv then error "data returned without a verified chain"; end;
    retire(e);
  end;

  rule "tracker encrypts the write"
    ent[e].live & !locked & ent[e].write & ent[e].cst = C_HAVE & ent[e].wst = W_NONE
    & ent[e].wdata
    & (!ent[e].partial | ent[e].verified) & write_may_land(e)
  ==>
  begin
    encrypt(ent[e].page, ent[e].line, ent[e].maj, ent[e].min);
    tags[ent[e].page][ent[e].line].val := ent[e].val;
    tags[ent[e].page][ent[e].line].maj := ent[e].maj;
    tags[ent[e].page][ent[e].line].min := ent[e].min;
    ent[e].wst := W_PEND;
  end;

  rule "DRAM acknowledges the write"
    ent[e].live & !locked & ent[e].wst = W_PEND
  ==>
  begin
    ddata[ent[e].page][ent[e].line].val := ent[e].val;
    ddata[ent[e].page][ent[e].line].maj := ent[e].maj;
    ddata[ent[e].page][ent[e].line].min := ent[e].min;
    retire(e);
  end;

  rule "tracker refuses the line"
    ent[e].live & !locked & ent[e].cst = C_REFUSED & ent[e].wdata
  ==>
  begin
    retire(e);
  end;
end;

-- Counter cache

rule "counter cache takes a request"
  chan.n > 0 & !locked
  & can_take(chan.q[0])
==>
var e : Ent;
    p : Page;
    c : CLine;
begin
  e := chan.q[0];
  p := ent[e].page;
  c := cl(p);
  reached(REACH_BUSY, busy_page(p));
  pop_chan();

  -- Rule 3 parks a request for a busy page behind the block's waiters. Rule 4
  -- answers it busy and records it, and after re-encryption serves only the
  -- oldest owed retry of the page, so a younger request in the channel waits.
  if (BUSY_RULE = 1 | BUSY_RULE = 2) & busy_page(p) then
    busy_answer(e);
  elsif BUSY_RULE = 3 & busy_page(p) then
    push_waiter(c, e);
    if mshr[c] = M_IDLE then mshr[c] := M_PARK; end;
  elsif BUSY_RULE = 4 & OWED_ORDER & !busy_page(p) & owed[p].n > 0 & owed[p].q[0] != e then
    reached(REACH_OWED, ent[e].age > ent[owed[p].q[0]].age);
    owe(p, e);
    busy_answer(e);
  elsif BUSY_RULE = 4 & busy_page(p) & mshr[c] = M_IDLE then
    owe(p, e);
    busy_answer(e);
  else
    if BUSY_RULE = 4 & !busy_page(p) then drop_owed(p, e); end;
    if mshr[c] != M_IDLE then
      push_waiter(c, e);
    elsif resident(c) then
      serve(e);
    else
      push_waiter(c, e);
      mshr[c] := M_WAIT;
    end;
  end;
end;

ruleset p : CLine do
  rule "counter cache answers a waiter"
    mshr[p] = M_DRAIN & !locked & waiters[p].n > 0 & can_serve(waiters[p].q[0])
  ==>
  var e : Ent;
      q : Page;
  begin
    e := waiters[p].q[0];
    q := ent[e].page;
    if (BUSY_RULE = 1 | BUSY_RULE = 2) & busy_page(q) then
      pop_waiter(p);
      busy_answer(e);
    elsif BUSY_RULE = 3 & busy_page(q) then
      mshr[p] := M_PARK;
    elsif BUSY_RULE = 4 & busy_page(q) then
      pop_waiter(p);
      owe(q, e);
      busy_answer(e);
    else
      pop_waiter(p);
      serve(e);
    end;
    if waiters[p].n = 0 & mshr[p] = M_DRAIN then mshr[p] := M_IDLE; end;
  end;

  rule "counter cache frees an empty MSHR"
    mshr[p] = M_DRAIN & waiters[p].n = 0
  ==>
  begin
    mshr[p] := M_IDLE;
  end;
end;

-- Walker: verify walks

ruleset p : CLine; s : Slot do
  rule "walker starts a verify walk"
    TREE & !locked & mshr[p] = M_WAIT & walk[s].kind = K_FREE & s < SLOTS - 1
    & !(exists t : Slot do walk[t].kind = K_FREE & t < s endexists)
  ==>
  begin
    walk[s].kind := K_VERIFY;
    walk[s].ctr := p;
    walk[s].bst := B_NEED;
    walk[s].checked := false;
    walk[s].pok := false;
    walk[s].gv := false;
    mshr[p] := M_WALK;
  end;
end;

ruleset s : Slot do
  rule "walker fetches the counter line"
    CREDITS = 0 & walk[s].kind = K_VERIFY & !locked & walk[s].bst = B_NEED
    & fetch_allowed(walk[s].ctr)
  ==>
  begin
    walk[s].bst := B_PEND;
  end;

  -- Enter the counter cache's request port only once the fetch may go, so
  -- that a fetch waiting for its write-back never holds the port
  rule "counter cache queues a line fetch"
    CREDITS > 0 & walk[s].kind = K_VERIFY & !locked & walk[s].bst = B_NEED
    & fetch_allowed(walk[s].ctr)
  ==>
  begin
    cport[cport_n] := s;
    cport_n := cport_n + 1;
    walk[s].bst := B_PORT;
  end;

  rule "DRAM returns the counter line"
    walk[s].kind = K_VERIFY & !locked & walk[s].bst = B_PEND
  ==>
  begin
    walk[s].blk := dmeta[walk[s].ctr];
    walk[s].bst := B_HAVE;
  end;

  -- Take the expected MAC from a fetched parent before that parent is verified
  rule "verify walk takes its expected MAC"
    walk[s].kind = K_VERIFY & !locked & isundefined(walk[s].exp)
    & (node_cached(1) | nm[1].st = N_HAVE | nm[1].st = N_IDLE)
  ==>
  var i : NodeIdx;
  begin
    if node_cached(1) then
      i := node_index(1);
      walk[s].exp := nc[i].node.ent[walk[s].ctr];
      walk[s].pok := true;
      walk[s].gv := nc[i].gv;
    elsif nm[1].st = N_HAVE then
      walk[s].exp := nm[1].node.ent[walk[s].ctr];
      walk[s].pok := false;
    else
      need_node(1);
    end;
  end;

  rule "verify walk checks the counter line"
    walk[s].kind = K_VERIFY & !locked & walk[s].bst = B_HAVE & !isundefined(walk[s].exp)
    & !walk[s].checked
  ==>
  begin
    if walk[s].blk.ver != walk[s].exp then
      error "false mismatch on a counter line";
    end;
    walk[s].checked := true;
  end;

  ruleset v : CtrIdx do
    rule "verify walk passes and the line is installed"
      walk[s].kind = K_VERIFY & !locked & walk[s].checked & walk[s].pok & ctr_victim_ok(v)
      & !(exists u : CtrIdx do !cc[u].valid & u != v endexists & cc[v].valid)
    ==>
    var p : CLine;
    begin
      p := walk[s].ctr;
      if walk[s].blk.ver != gmeta[p].ver then error "stale counter line accepted"; end;
      if wb_holds(p) then error "counter line cached while its write-back is pending"; end;
      reached(REACH_EVICT_RACE, cc[v].valid & cc[v].dirty & (nm[1].st != N_IDLE | !node_cached(1)));
      if CHANNEL_RACES then
        reached(REACH_EVICT_BUSY, cc[v].valid & cc[v].dirty
                                  & data_reads(node_channel(1)) + RESERVED >= CREDITS);
      end;
      evict_ctr(v);
      cc[v].valid := true;
      cc[v].ctr := p;
      cc[v].blk := walk[s].blk;
      cc[v].dirty := false;
      cc[v].gv := walk[s].gv;
      mshr[p] := M_DRAIN;
      undefine walk[s];
      walk[s].kind := K_FREE;
    end;
  end;
end;

-- Send the oldest line fetch of the counter cache once its channel has a
-- slot. The fetches behind it wait, whatever their channel.
rule "counter cache sends a line fetch"
  CREDITS > 0 & cport_n > 0 & !locked & slot_free(ctr_channel(walk[cport[0]].ctr), false)
==>
begin
  walk[cport[0]].bst := B_PEND;
  for j : Slot do
    if j + 1 < cport_n then cport[j] := cport[j + 1]; end;
  end;
  cport_n := cport_n - 1;
  undefine cport[cport_n];
end;

-- Walker: node fetches, merged across walks

ruleset k : Level do
  rule "walker fetches a node"
    CREDITS = 0 & nm[k].st = N_NEED & !locked & fetch_allowed(node_item(k))
  ==>
  begin
    nm[k].st := N_PEND;
  end;

  rule "walker queues a node fetch"
    CREDITS > 0 & nm[k].st = N_NEED & !locked & fetch_allowed(node_item(k))
  ==>
  begin
    wport[wport_n] := k;
    wport_n := wport_n + 1;
    nm[k].st := N_PORT;
  end;

  rule "DRAM returns a node"
    nm[k].st = N_PEND & !locked
  ==>
  begin
    nm[k].node := dmeta[node_item(k)];
    nm[k].st := N_HAVE;
  end;

  rule "node fetch takes its expected MAC"
    nm[k].st != N_IDLE & !locked & isundefined(nm[k].exp)
    & parent_ready(k)
  ==>
  var i : NodeIdx;
  begin
    if k = LEVELS then
      nm[k].exp := droot;
      nm[k].pok := true;
      nm[k].gv := true;
    elsif node_cached(k + 1) then
      i := node_index(k + 1);
      nm[k].exp := nc[i].node.ent[0];
      nm[k].pok := true;
      nm[k].gv := nc[i].gv;
    elsif nm[k + 1].st = N_HAVE then
      nm[k].exp := nm[k + 1].node.ent[0];
      nm[k].pok := false;
    else
      need_node(k + 1);
    end;
  end;

  rule "node fetch checks the node"
    nm[k].st = N_HAVE & !locked & !isundefined(nm[k].exp) & !nm[k].checked
  ==>
  begin
    if nm[k].node.ver != nm[k].exp then
      error "false mismatch on a tree node";
    end;
    reached(REACH_EARLY_CHECK, !nm[k].pok);
    nm[k].checked := true;
  end;

  ruleset v : NodeIdx do
    rule "node is installed"
      nm[k].st = N_HAVE & !locked & nm[k].checked & (nm[k].pok | !INSTALL_TOP_DOWN)
      & node_victim_ok(v)
      & !(exists u : NodeIdx do !nc[u].valid & u != v endexists & nc[v].valid)
    ==>
    var gv : boolean;
    begin
      if node_cached(k) then error "node cached twice"; end;
      if nm[k].node.ver != gmeta[node_item(k)].ver then error "stale node accepted"; end;
      if wb_holds(node_item(k)) then error "node cached while its write-back is pending"; end;
      gv := nm[k].pok & nm[k].gv;
      evict_node(v);
      nc[v].valid := true;
      nc[v].lvl := k;
      nc[v].node := nm[k].node;
      nc[v].dirty := false;
      nc[v].gv := gv;
      undefine nm[k];
      nm[k].st := N_IDLE;

      -- Release the children that checked against this node
      if k = 1 then
        for s : Slot do
          if walk[s].kind = K_VERIFY then
            if !isundefined(walk[s].exp) & !walk[s].pok then
              walk[s].pok := true;
              walk[s].gv := gv;
            end;
          end;
        end;
      else
        if nm[k - 1].st != N_IDLE then
          if !isundefined(nm[k - 1].exp) & !nm[k - 1].pok then
            nm[k - 1].pok := true;
            nm[k - 1].gv := gv;
          end;
        end;
      end;
    end;
  end;
end;

rule "walker sends a node fetch"
  CREDITS > 0 & wport_n > 0 & !locked & slot_free(node_channel(wport[0]), false)
==>
begin
  if CHANNEL_RACES then
    reached(REACH_RESERVED, data_reads(node_channel(wport[0])) + RESERVED >= CREDITS
                            & exists s : Slot do
                                walk[s].kind = K_UPDATE & walk[s].pos = wport[0] & !walk[s].hashing
                              endexists);
  end;
  nm[wport[0]].st := N_PEND;
  for j : PortIdx do
    if j + 1 < wport_n then wport[j] := wport[j + 1]; end;
  end;
  wport_n := wport_n - 1;
  undefine wport[wport_n];
end;

-- Walker: update walks

ruleset s : Slot do
  rule "walker starts an update walk"
    uq_n > 0 & !locked & walk[s].kind = K_FREE
    & !(exists t : Slot do walk[t].kind = K_FREE & t < s endexists)
  ==>
  begin
    walk[s].kind := K_UPDATE;
    walk[s].ctr := uq[0].ctr;
    walk[s].child := uq[0].ctr;
    walk[s].mac := uq[0].mac;
    walk[s].pos := 1;
    walk[s].hashing := false;
    walk[s].uage := update_count() - 1;
    for u : UqIdx do
      if u + 1 < uq_n then uq[u] := uq[u + 1]; end;
    end;
    uq_n := uq_n - 1;
    undefine uq[uq_n];
  end;

  rule "update walk asks for its node"
    walk[s].kind = K_UPDATE & !locked & !walk[s].hashing & walk[s].pos <= LEVELS
    & !node_cached(walk[s].pos) & nm[walk[s].pos].st = N_IDLE
  ==>
  begin
    need_node(walk[s].pos);
  end;

  rule "update walk writes a node"
    walk[s].kind = K_UPDATE & !locked & !walk[s].hashing & walk[s].pos <= LEVELS
    & node_cached(walk[s].pos) & older_updates_past(s, walk[s].pos)
  ==>
  var i : NodeIdx;
      k : Level;
      index : CLine;
  begin
    k := walk[s].pos;
    i := node_index(k);
    if k = 1 then index := walk[s].ctr; else index := 0; end;
    nc[i].node.ent[index] := walk[s].mac;
    nc[i].node.ver := nc[i].node.ver + 1;
    nc[i].dirty := true;
    gmeta[node_item(k)] := nc[i].node;
    snoop(k, index, walk[s].mac);
    walk[s].child := node_item(k);
    walk[s].mac := nc[i].node.ver;
    walk[s].pos := k + 1;
    walk[s].hashing := true;
  end;

  rule "update walk finishes a MAC"
    walk[s].kind = K_UPDATE & !locked & walk[s].hashing
  ==>
  begin
    walk[s].hashing := false;
  end;

  rule "update walk writes the on-chip entry"
    walk[s].kind = K_UPDATE & !locked & !walk[s].hashing & walk[s].pos = LEVELS + 1
    & older_updates_past(s, LEVELS + 1)
  ==>
  begin
    droot := walk[s].mac;
    snoop(LEVELS + 1, 0, walk[s].mac);
    for o : Slot do
      if walk[o].kind = K_UPDATE & walk[o].uage > walk[s].uage then
        walk[o].uage := walk[o].uage - 1;
      end;
    end;
    undefine walk[s];
    walk[s].kind := K_FREE;
  end;
end;

-- Write-back buffer

ruleset b : WbIdx do
  rule "DRAM acknowledges a write-back"
    wb[b].valid & !locked
  ==>
  begin
    reached(REACH_MAC_WINDOW, mac_pending(wb[b].item));
    dmeta[wb[b].item] := wb[b].meta;
    undefine wb[b];
    wb[b].valid := false;
  end;
end;

-- Data reads of other lines that keep the parent's channel busy

rule "tracker sends a data read of another line"
  back_left > 0 & !locked & slot_free(node_channel(1), true)
==>
begin
  back := back + 1;
  back_left := back_left - 1;
end;

rule "DRAM returns a data read of another line"
  back > 0 & !locked & !held_busy(node_channel(1))
==>
begin
  back := back - 1;
end;

-- Re-encryption engine

rule "engine sees the old copies settle"
  re.st = R_WAIT & !locked
  & !(exists e : Ent do ent[e].live & ent[e].old_copy
      & (!WAIT_VERIFIED | (ent[e].write & ent[e].cst != C_REFUSED) | needs_line(e)) endexists)
==>
begin
  re.st := R_NEXT;
end;

function reenc_next() : 0..LINES;
begin
  for l : Line do
    if l != re.skip & !re.done[l] then return l; end;
  end;
  return LINES;
end;

rule "engine picks the next line"
  re.st = R_NEXT & !locked
  & (reenc_next() = LINES | slot_free(data_channel(re.page, reenc_next()), true))
==>
var found : boolean;
begin
  found := false;
  for l : Line do
    if !found & l != re.skip & !re.done[l] then
      re.line := l;
      found := true;
    end;
  end;
  if found then
    re.st := R_PEND;
    re.tries := 0;
  else
    reenc_done();
  end;
end;

rule "DRAM returns a line to the engine"
  re.st = R_PEND & !locked & !held_busy(data_channel(re.page, re.line))
==>
begin
  re.data := ddata[re.page][re.line];
  re.tag := tags[re.page][re.line];
  re.st := R_WRITE;
end;

rule "DRAM fails an engine read"
  re.st = R_PEND & !locked & errs < DN_ERRORS & ENGINE_ERRORS
  & !held_busy(data_channel(re.page, re.line))
==>
begin
  errs := errs + 1;
  reached(REACH_RETRY, true);
  if RETRY_LINE_READS then
    if re.tries < RETRIES then
      re.tries := re.tries + 1;
    else
      lock_engine();
    end;
  else
    re.done[re.line] := true;
    re.st := R_NEXT;
  end;
end;

rule "engine re-encrypts the line"
  re.st = R_WRITE & !locked
==>
begin
  if !line_ok(re.data, re.tag, re.omaj, re.omin[re.line]) then
    error "false mismatch in re-encryption";
  end;
  encrypt(re.page, re.line, re.nmaj, 0);
  tags[re.page][re.line].val := re.data.val;
  tags[re.page][re.line].maj := re.nmaj;
  tags[re.page][re.line].min := 0;
  re.st := R_WACK;
end;

rule "DRAM acknowledges an engine write"
  re.st = R_WACK & !locked
==>
begin
  ddata[re.page][re.line].val := re.data.val;
  ddata[re.page][re.line].maj := re.nmaj;
  ddata[re.page][re.line].min := 0;
  undefine re.data;
  undefine re.tag;
  re.done[re.line] := true;
  re.st := R_NEXT;
end;

-- Initialization command over one page or the whole window

ruleset p : Page do
  rule "register block starts an initialization"
    INIT & !locked & init.st = I_IDLE & (!INIT_WHOLE | p = 0)
  ==>
  begin
    init.st := I_WAIT;
    init.first := p;
    init.last := p;
    if INIT_WHOLE then init.last := PAGES - 1; end;
    init.edge := false;
    init.fetch := false;
    init.tries := 0;
    for q : Page do
      if in_region(q) & is_edge(q) then
        assert !init.edge "second edge page in the model";
        init.edge := true;
        init.epage := q;
      end;
    end;

    -- Refuse every write of the region that waits for its W beats
    if INIT_REFUSE then
      for e : Ent do
        if ent[e].live then
          if in_region(ent[e].page) & ent[e].write & ent[e].cst = C_HOLD & !ent[e].wdata then
            reached(REACH_INIT_LATE, true);
            init_refuse(e);
          end;
        end;
      end;
    end;
  end;
end;

rule "initialization ends its wait"
  INIT & !locked & init.st = I_WAIT & re.st = R_IDLE
  & !(exists q : Page do in_region(q) & owed[q].n > 0 endexists)
  & !(exists c : CLine do line_in_region(c) & mshr[c] != M_IDLE endexists)
  & !(exists e : Ent do ent[e].live & in_region(ent[e].page) & ent[e].cst != C_REFUSED
      & (INIT_REFUSE | !init_excepted(e)) endexists)
==>
begin
  if mark = MAJOR_MAX then error "major bound of the model reached"; end;
  mark := mark + 1;
  init.maj := mark;

  -- Drop the region's counter lines without writing them back, and keep
  -- the edge line
  for i : CtrIdx do
    if cc[i].valid then
      if line_in_region(cc[i].ctr) then
        undefine cc[i];
        cc[i].valid := false;
      end;
    end;
  end;
  if init.edge then init.st := I_EDGE; else init.st := I_STREAM; end;
end;

-- Open the MSHR of an edge line that is not cached, so that it is fetched
-- and verified as for a miss
rule "counter cache fetches the edge line"
  INIT & !locked & init.st = I_EDGE & !init.fetch & !resident(cl(init.epage))
  & mshr[cl(init.epage)] = M_IDLE
==>
begin
  init.fetch := true;
  mshr[cl(init.epage)] := M_WAIT;
end;

rule "counter cache rewrites the edge page"
  INIT & !locked & init.st = I_EDGE & resident(cl(init.epage))
  & (mshr[cl(init.epage)] = M_IDLE | (init.fetch & mshr[cl(init.epage)] = M_DRAIN))
==>
var i : CtrIdx;
    c : CLine;
    h : Half;
begin
  c := cl(init.epage);
  h := hf(init.epage);
  i := ctr_index(c);
  reached(REACH_EDGE, true);
  reached(REACH_EDGE_FETCH, init.fetch);
  if in_window(c, 1 - h) then reached(REACH_EDGE_BUSY, busy_page(2 * c + 1 - h)); end;
  clear_page(cc[i].blk, h, init.maj);
  cc[i].blk.ver := cc[i].blk.ver + 1;
  cc[i].dirty := true;
  gmeta[c] := cc[i].blk;
  init.fetch := false;
  init.st := I_STREAM;
end;

rule "DRAM fails the edge fetch"
  INIT & !locked & init.st = I_EDGE & init.fetch & mshr[cl(init.epage)] = M_WAIT
  & errs < DN_ERRORS & (EDGE_RETRY | waiters[cl(init.epage)].n = 0)
==>
begin
  errs := errs + 1;
  reached(REACH_EDGE_ERROR, true);
  if EDGE_RETRY then
    if init.tries < RETRIES then
      init.tries := init.tries + 1;
    else
      lock_engine();
    end;
  else
    -- Drop the fill as for a plain read, and go on with the stream
    mshr[cl(init.epage)] := M_IDLE;
    init.fetch := false;
    init.st := I_STREAM;
  end;
end;

rule "initialization writes the region"
  INIT & !locked & init.st = I_STREAM
==>
begin
  for p : Page do
    if in_region(p) then
      for l : Line do
        encrypt(p, l, init.maj, 0);
        ddata[p][l].val := 0;
        ddata[p][l].maj := init.maj;
        ddata[p][l].min := 0;
        tags[p][l] := ddata[p][l];
        latest[p][l] := 0;
      end;
    end;
  end;

  -- Write every counter line inside the region whole
  for c : CLine do
    if line_in_region(c) then
      dmeta[c].ver := gmeta[c].ver + 1;
      for x : ExtIdx do
        clear_ext(dmeta[c], x);
      end;
      for h : Half do
        if in_window(c, h) then
          clear_page(dmeta[c], h, init.maj);
        else
          clear_page(dmeta[c], h, 0);
        end;
      end;
      gmeta[c] := dmeta[c];
    end;
  end;
  init.st := I_DONE;
  undefine init.maj;
  undefine init.edge;
  undefine init.epage;
  undefine init.fetch;
  undefine init.tries;
end;

-- Fetch a counter line without a tree, as initialization configurations do.
-- The tree is current, so a line that DRAM holds behind it fails its check.
ruleset p : CLine; v : CtrIdx do
  rule "counter cache fetches a line outside the tree"
    !TREE & !locked & mshr[p] = M_WAIT & !cc[v].valid
    & !(exists u : CtrIdx do u < v & !cc[u].valid endexists)
  ==>
  begin
    if dmeta[p].ver != gmeta[p].ver then error "false mismatch on a counter line"; end;
    cc[v].valid := true;
    cc[v].ctr := p;
    cc[v].blk := dmeta[p];
    cc[v].dirty := false;
    cc[v].gv := true;
    mshr[p] := M_DRAIN;
  end;
end;

-- Rest

rule "engine at rest"
  at_rest() | locked
==>
begin
end;

invariant "one copy of each counter line"
  forall i : CtrIdx do forall j : CtrIdx do
    (i != j & cc[i].valid & cc[j].valid) -> cc[i].ctr != cc[j].ctr
  endforall endforall;

invariant "cached counter lines are current"
  forall i : CtrIdx do
    cc[i].valid -> (cc[i].blk.ver = gmeta[cc[i].ctr].ver & !wb_holds(cc[i].ctr))
  endforall;

invariant "cached nodes are current"
  forall i : NodeIdx do
    nc[i].valid -> (nc[i].node.ver = gmeta[node_item(nc[i].lvl)].ver
                    & !wb_holds(node_item(nc[i].lvl)))
  endforall;

invariant "every line decrypts to its latest value at rest"
  at_rest() ->
  forall p : Page do forall l : Line do
    line_ok(ddata[p][l], tags[p][l], ctr_major(p), ctr_minor(p, l))
    & ddata[p][l].val = latest[p][l]
  endforall endforall;

invariant "the tree authenticates every uncached copy at rest"
  (at_rest() & TREE) ->
  (forall c : CLine do !resident(c) -> node_entry(1, c) = dmeta[c].ver endforall
   & forall k : Level do
       (!node_cached(k) & k < LEVELS -> node_entry(k + 1, 0) = dmeta[node_item(k)].ver)
       & (!node_cached(k) & k = LEVELS -> droot = dmeta[node_item(k)].ver)
     endforall);

cover "an update walk's node fetch waits for a slot behind data reads"
  !HOLD_RACES | update_waits_behind_data();

cover "a master holds a request for a free channel behind a busy one"
  !HOLD_RACES | walker_holds() | counter_cache_holds();
