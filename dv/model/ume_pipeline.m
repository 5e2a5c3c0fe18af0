-- Counter cache pipeline model

const
  PAGES : 3;
  WAITERS : 6;
  REQUESTS : 5;
  INIT : false;
  INIT_EDGE : false;
  SPLIT : false;

  -- Rule switches. True selects the rule the specification keeps.
  FORWARD : true;
  SNOOP_IN_FLIGHT : true;
  INIT_REFUSE : true;
  BYPASS : true;
  BYPASS_LINE : true;
  STALL : false;
  KEEP_FOR_JOIN : true;
  AHEAD : true;

type
  Page : 0..PAGES-1;
  CLine : 0..(PAGES+1)/2-1;
  Half : 0..1;
  Cnt : 0..REQUESTS+1;
  Seq : 0..REQUESTS;
  WaitIdx : 0..WAITERS-1;
  WaitCount : 0..WAITERS;
  Kind : enum { K_REQ, K_DRAIN, K_FILL };
  Op : enum { OP_READ, OP_INC, OP_EDGE };

  -- The count of each page of a counter line stands for its counters
  Value : array[Half] of Cnt;

  Stage : record
    valid : boolean;
    kind : Kind;
    op : Op;
    page : Page;
    seq : Seq;
    hit : boolean;
    cnt : Value;
    dirty : boolean;
    join : boolean;
    refused : boolean;
  end;

  Waiter : record
    op : Op;
    page : Page;
    seq : Seq;
  end;

  MshrState : enum { M_IDLE, M_HOLD, M_FETCH, M_FILL, M_PIPE, M_DRAIN };
  ExpState : enum { X_NONE, X_FLIGHT, X_VALID };

  Mshr : record
    st : MshrState;
    fetched : boolean;
    cnt : Value;
    xst : ExpState;
    exp : Value;
    q : array[WaitIdx] of Waiter;
    n : WaitCount;
  end;

  Line : record
    valid : boolean;
    ctr : CLine;
    cnt : Value;
    dirty : boolean;
  end;

  Pending : record
    valid : boolean;
    ctr : CLine;
    cnt : Value;
  end;

  Input : enum { IN_NONE, IN_READ, IN_INC };
  InitState : enum { I_IDLE, I_DROPPED, I_EDGE, I_DONE };

var
  chan : record
    valid : boolean;
    op : Op;
    page : Page;
  end;
  s1 : Stage;
  s2 : Stage;
  s3 : Stage;
  s4 : Stage;
  ram : Line;
  mshr : array[CLine] of Mshr;
  wb : Pending;
  upd : Pending;
  dram : array[CLine] of Value;
  parent : array[CLine] of Value;
  sent : Seq;
  tick : boolean;
  init : InitState;

  -- Ghost state
  arrived : array[Page] of Seq;
  answered : array[Page] of Seq;
  count : array[Page] of Cnt;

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

-- Tell whether a page lies in the region of the command. A whole command
-- covers counter line 0, an edge command page 1 alone.
function in_region(p : Page) : boolean;
begin
  if INIT_EDGE then return p = 1; end;
  return cl(p) = 0;
end;

procedure clear_stage(var s : Stage);
begin
  undefine s;
  s.valid := false;
end;

function at_rest() : boolean;
begin
  if sent != REQUESTS | chan.valid | s1.valid | s2.valid | s3.valid | s4.valid then
    return false;
  end;
  if init = I_DROPPED | init = I_EDGE then return false; end;
  if wb.valid | upd.valid then return false; end;
  for c : CLine do
    if mshr[c].st != M_IDLE then return false; end;
  end;
  return true;
end;

-- Find a drained waiter of the line behind the retiring stage. With a split
-- execute stage, a request that has decided to join the MSHR can also sit
-- between the compare stage and the retiring one, and the MSHR must stay
-- open for it.
function drain_in_pipe(c : CLine) : boolean;
begin
  if s1.valid & s1.kind = K_DRAIN & cl(s1.page) = c then return true; end;
  if s2.valid & s2.kind = K_DRAIN & cl(s2.page) = c then return true; end;
  if !SPLIT | !s3.valid then return false; end;
  if cl(s3.page) != c then return false; end;
  return s3.kind = K_DRAIN | (KEEP_FOR_JOIN & s3.kind = K_REQ & s3.join);
end;

function stage_on(s : Stage; f : Page) : boolean;
begin
  return s.valid & in_region(s.page) & (s.page = f | !INIT_EDGE);
end;

-- Check that the command may start: nothing of the region in the pipeline,
-- the MSHRs, the write-back entry or the walker
function init_may_start() : boolean;
begin
  if chan.valid then
    if in_region(chan.page) then return false; end;
  end;
  for f : Page do
    if in_region(f) then
      if stage_on(s1, f) | stage_on(s2, f) | stage_on(s3, f) | stage_on(s4, f) then
        return false;
      end;
      for c : CLine do
        for j : WaitIdx do
          if j < mshr[c].n then
            if mshr[c].q[j].page = f then return false; end;
          end;
        end;
      end;
    end;
  end;
  if INIT_EDGE then return true; end;
  if (wb.valid & wb.ctr = 0) | (upd.valid & upd.ctr = 0) then return false; end;
  return mshr[0].st = M_IDLE;
end;

-- Keep a fill from evicting a line whose waiters are still being answered
function victim_waits(c : CLine) : boolean;
begin
  for q : CLine do
    if q != c & (mshr[q].st = M_PIPE | mshr[q].st = M_DRAIN) then return true; end;
  end;
  return false;
end;

procedure new_value(var v : Value; c : CLine);
begin
  for h : Half do
    if in_window(c, h) then v[h] := count[2 * c + h]; else v[h] := 0; end;
  end;
end;

-- Write the line, answer or file a miss in the last stage
procedure retire(s : Stage);
var p : Page;
    c : CLine;
    h : Half;
begin
  p := s.page;
  c := cl(p);
  h := hf(p);
  if s.refused then
    if s.seq != answered[p] then error "counter answers out of arrival order"; end;
    answered[p] := answered[p] + 1;
  elsif s.kind = K_FILL then
    if init = I_DROPPED & c = 0 & !INIT_EDGE then error "dropped line installed again"; end;
    if ram.valid & ram.dirty & ram.ctr != c then
      assert !wb.valid & !upd.valid "eviction without a free write-back entry";
      wb.valid := true;
      wb.ctr := ram.ctr;
      wb.cnt := ram.cnt;
      upd.valid := true;
      upd.ctr := ram.ctr;
      upd.cnt := ram.cnt;
    end;
    ram.valid := true;
    ram.ctr := c;
    ram.cnt := s.cnt;
    ram.dirty := false;
    assert mshr[c].st = M_PIPE "fill without its MSHR";
    mshr[c].st := M_DRAIN;
  elsif s.hit then
    ram.valid := true;
    ram.ctr := c;
    ram.cnt := s.cnt;
    ram.dirty := s.dirty;
    -- Keep the tracker's answers in arrival order per page. The edge request
    -- comes from the initialization engine and is not ordered with them.
    if s.op != OP_EDGE then
      if s.seq != answered[p] then error "counter answers out of arrival order"; end;
      answered[p] := answered[p] + 1;
    end;
    if s.op = OP_READ then
      if s.cnt[h] != count[p] then error "stale counter returned"; end;
    else
      if s.cnt[h] != count[p] + 1 then error "counter value handed out twice"; end;
      count[p] := count[p] + 1;
    end;
    if in_window(c, 1 - h) then
      if s.cnt[1 - h] != count[2 * c + 1 - h] then error "increment of the other page lost"; end;
    end;
    if s.op = OP_EDGE then
      assert init = I_EDGE "edge answer not expected";
      init := I_DONE;
    end;

    -- Keep the MSHR until its last waiter leaves the pipeline
    if s.kind = K_DRAIN & mshr[c].n = 0 & !drain_in_pipe(c) then
      undefine mshr[c];
      mshr[c].st := M_IDLE;
      mshr[c].n := 0;
      mshr[c].xst := X_NONE;
    end;
  elsif s.join then
    if mshr[c].st = M_IDLE then error "miss joins a free MSHR"; end;
    mshr[c].q[mshr[c].n].op := s.op;
    mshr[c].q[mshr[c].n].page := p;
    if s.op != OP_EDGE then mshr[c].q[mshr[c].n].seq := s.seq; end;
    mshr[c].n := mshr[c].n + 1;
  else
    if mshr[c].st != M_IDLE then error "second MSHR for one line"; end;
    mshr[c].st := M_HOLD;
    mshr[c].fetched := false;
    mshr[c].q[0].op := s.op;
    mshr[c].q[0].page := p;
    if s.op != OP_EDGE then mshr[c].q[0].seq := s.seq; end;
    mshr[c].n := 1;
    mshr[c].xst := X_FLIGHT;
    mshr[c].exp := parent[c];
  end;
end;

-- Compare tags and look up the MSHRs
procedure compare(var s : Stage; listed : boolean);
var p : Page;
    c : CLine;
begin
  p := s.page;
  c := cl(p);
  if FORWARD then
    s.hit := ram.valid & ram.ctr = c;
    if s.hit then
      s.cnt := ram.cnt;
      s.dirty := ram.dirty;
    end;
  end;
  s.join := false;
  s.refused := false;
  if s.kind = K_REQ & s.op != OP_EDGE & INIT_REFUSE & (init = I_DROPPED | init = I_EDGE)
     & in_region(p) then
    s.hit := false;
    s.refused := true;
  elsif s.kind = K_FILL then
    s.hit := false;
  elsif s.kind = K_DRAIN then
    if !s.hit then error "drained waiter misses"; end;
  elsif (FORWARD & mshr[c].st != M_IDLE) | (!FORWARD & listed) then
    s.hit := false;
    s.join := true;
  elsif SPLIT & AHEAD & s4.valid then
    -- See the operation in the execute stage as it will leave it: a fill
    -- of another line evicts this one, and a miss of this line opens its
    -- MSHR
    if s4.kind = K_FILL & cl(s4.page) != c then
      s.hit := false;
    elsif s4.kind = K_REQ & !s4.hit & !s4.join & !s4.refused & cl(s4.page) = c then
      s.hit := false;
      s.join := true;
    end;
  end;
end;

-- Add one to the page's count, which stands for the minor add, the rebase
-- and the overflow, or for the rewrite of an edge page
procedure execute(var s : Stage);
var h : Half;
begin
  h := hf(s.page);
  if s.hit & s.op != OP_READ then
    if s.cnt[h] = REQUESTS + 1 then error "count bound of the model reached"; end;
    s.cnt[h] := s.cnt[h] + 1;
    s.dirty := true;
  end;
end;

-- Take the line from the operation that leaves the write stage, on the
-- same counter line or, for the earlier rule, on the same page
procedure bypass(var s : Stage; ahead : Stage);
begin
  if s.valid & s.hit & ahead.valid & ahead.hit & !ahead.refused then
    if (BYPASS_LINE & cl(ahead.page) = cl(s.page)) | (!BYPASS_LINE & ahead.page = s.page) then
      s.cnt := ahead.cnt;
      s.dirty := ahead.dirty;
    end;
  end;
end;

startstate
begin
  undefine chan;
  chan.valid := false;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  clear_stage(s4);
  undefine ram;
  ram.valid := false;
  for c : CLine do
    undefine mshr[c];
    mshr[c].st := M_IDLE;
    mshr[c].n := 0;
    mshr[c].xst := X_NONE;
    for h : Half do
      dram[c][h] := 0;
      parent[c][h] := 0;
    end;
  end;
  for p : Page do
    arrived[p] := 0;
    answered[p] := 0;
    count[p] := 0;
  end;
  undefine wb;
  wb.valid := false;
  undefine upd;
  upd.valid := false;
  sent := 0;
  tick := false;
  init := I_IDLE;
end;

ruleset input : Input; page : Page; dn : 0..(PAGES+1)/2; wback : boolean; update : boolean;
        command : boolean do
  rule "cycle"
    (input = IN_NONE | (sent < REQUESTS & !chan.valid & !(command & init = I_DROPPED & INIT_EDGE)))
    & (input != IN_NONE | page = 0)
    & (!command | (INIT & ((init = I_DROPPED & (INIT_EDGE -> !chan.valid))
                           | (init = I_IDLE & init_may_start()))))
  ==>
  var stall : boolean;
      hold : boolean;
      moved : boolean;
      snap : Line;
      ahead : Stage;
      listed : array[CLine] of boolean;
      next1 : Stage;
  begin
    -- Start the command, then write the region's new line or send the
    -- edge request
    if command then
      if init = I_IDLE then
        if !INIT_EDGE & ram.valid & ram.ctr = 0 then
          undefine ram;
          ram.valid := false;
        end;
        init := I_DROPPED;
      elsif INIT_EDGE then
        chan.valid := true;
        chan.page := 1;
        chan.op := OP_EDGE;
        init := I_EDGE;
      else
        new_value(dram[0], 0);
        new_value(parent[0], 0);
        init := I_DONE;
      end;
    end;

    -- Advance the walker, DRAM and write-back
    if update & upd.valid then
      parent[upd.ctr] := upd.cnt;
      if mshr[upd.ctr].xst = X_VALID then
        mshr[upd.ctr].exp := upd.cnt;
      elsif mshr[upd.ctr].xst = X_FLIGHT & SNOOP_IN_FLIGHT then
        cover "an update meets an expected MAC in flight" mshr[upd.ctr].exp != upd.cnt;
        mshr[upd.ctr].exp := upd.cnt;
      end;
      undefine upd;
      upd.valid := false;
    end;
    if wback & wb.valid then
      dram[wb.ctr] := wb.cnt;
      undefine wb;
      wb.valid := false;
    end;
    if dn > 0 then
      if mshr[dn - 1].st = M_FETCH & !mshr[dn - 1].fetched then
        mshr[dn - 1].fetched := true;
        mshr[dn - 1].cnt := dram[dn - 1];
      end;
    end;
    for c : CLine do
      if mshr[c].xst = X_FLIGHT then mshr[c].xst := X_VALID; end;
      if mshr[c].st = M_HOLD then
        if !(wb.valid & wb.ctr = c) & !(upd.valid & upd.ctr = c) then
          mshr[c].st := M_FETCH;
        end;
      end;
      if mshr[c].st = M_FETCH & mshr[c].fetched & mshr[c].xst = X_VALID then
        if mshr[c].cnt != mshr[c].exp then error "false mismatch on a counter line"; end;
        mshr[c].st := M_FILL;
      end;
    end;

    -- Advance the pipeline. The last stage is s4 with a split execute
    -- stage and s3 without.
    if SPLIT then
      stall := s4.valid & s4.kind = K_FILL & ram.valid & ram.dirty & ram.ctr != cl(s4.page)
               & (wb.valid | upd.valid);
    else
      stall := s3.valid & s3.kind = K_FILL & ram.valid & ram.dirty & ram.ctr != cl(s3.page)
               & (wb.valid | upd.valid);
    end;
    hold := false;
    if !stall then
      -- Sample the RAM and the MSHRs before this cycle's writes, since a
      -- read and a write of one address in one cycle return the old data
      snap := ram;
      for c : CLine do
        listed[c] := mshr[c].st != M_IDLE;
      end;
      if SPLIT then
        -- Hold the compare stage behind an operation of its line or a fill,
        -- when the execute stage stalls rather than bypasses
        hold := STALL & s2.valid & s3.valid
                & (cl(s3.page) = cl(s2.page) | s3.kind = K_FILL);
        ahead := s4;
        if s4.valid then retire(s4); end;
        s4 := s3;
        if BYPASS then bypass(s4, ahead); end;
        if s4.valid then execute(s4); end;
        if hold then
          clear_stage(s3);
        else
          s3 := s2;
          if s3.valid then compare(s3, listed[cl(s3.page)]); end;
        end;
      else
        if s3.valid then retire(s3); end;
        s3 := s2;
        if s3.valid then
          compare(s3, listed[cl(s3.page)]);
          execute(s3);
        end;
      end;
    end;
    if !stall & !hold then
      s2 := s1;
      if s2.valid then
        s2.hit := snap.valid & snap.ctr = cl(s2.page);
        if s2.hit then
          s2.cnt := snap.cnt;
          s2.dirty := snap.dirty;
        end;
      end;

      -- Issue a fill, else a drained waiter, else a new request
      clear_stage(next1);
      moved := false;
      for c : CLine do
        if !moved & mshr[c].st = M_FILL & !victim_waits(c) then
          next1.valid := true;
          next1.kind := K_FILL;
          next1.page := 2 * c;
          next1.cnt := mshr[c].cnt;
          mshr[c].st := M_PIPE;
          mshr[c].xst := X_NONE;
          undefine mshr[c].exp;
          moved := true;
        end;
      end;
      for c : CLine do
        if !moved & mshr[c].st = M_DRAIN & mshr[c].n > 0 then
          next1.valid := true;
          next1.kind := K_DRAIN;
          next1.page := mshr[c].q[0].page;
          next1.op := mshr[c].q[0].op;
          if mshr[c].q[0].op != OP_EDGE then next1.seq := mshr[c].q[0].seq; end;
          for j : WaitIdx do
            if j + 1 < mshr[c].n then mshr[c].q[j] := mshr[c].q[j + 1]; end;
          end;
          mshr[c].n := mshr[c].n - 1;
          undefine mshr[c].q[mshr[c].n];
          moved := true;
        end;
      end;
      if !moved & chan.valid & !(command & chan.op = OP_EDGE) then
        next1.valid := true;
        next1.kind := K_REQ;
        next1.page := chan.page;
        next1.op := chan.op;
        if chan.op != OP_EDGE then
          next1.seq := arrived[chan.page];
          arrived[chan.page] := arrived[chan.page] + 1;
        end;
        undefine chan;
        chan.valid := false;
      end;
      s1 := next1;
    end;

    -- Take a new request
    if input != IN_NONE then
      chan.valid := true;
      chan.page := page;
      if input = IN_READ then chan.op := OP_READ; else chan.op := OP_INC; end;
      sent := sent + 1;
    end;
  end;
end;

rule "pipeline at rest"
  at_rest()
==>
begin
  tick := !tick;
end;

invariant "a dirty line has one owner"
  !(ram.valid & wb.valid & ram.ctr = wb.ctr);

invariant "lines and the tree are current at rest"
  at_rest() ->
  forall c : CLine do
    forall h : Half do
      in_window(c, h) ->
      (((ram.valid & ram.ctr = c) -> ram.cnt[h] = count[2 * c + h])
       & (!(ram.valid & ram.ctr = c) -> (dram[c][h] = count[2 * c + h] & parent[c] = dram[c])))
    endforall
  endforall;
