-- Counter cache pipeline model

const
  PAGES : 2;
  WAITERS : 6;
  REQUESTS : 6;
  INIT : false;

  -- Rule switches. True selects the rule the specification keeps.
  FORWARD : true;
  SNOOP_IN_FLIGHT : true;
  INIT_REFUSE : true;

type
  Page : 0..PAGES-1;
  Cnt : 0..REQUESTS;
  Seq : 0..REQUESTS;
  WaitIdx : 0..WAITERS-1;
  WaitCount : 0..WAITERS;
  Kind : enum { K_REQ, K_DRAIN, K_FILL };
  Op : enum { OP_READ, OP_INC };

  Stage : record
    valid : boolean;
    kind : Kind;
    op : Op;
    page : Page;
    seq : Seq;
    hit : boolean;
    cnt : Cnt;
    dirty : boolean;
    join : boolean;
    refused : boolean;
  end;

  Waiter : record
    op : Op;
    seq : Seq;
  end;

  MshrState : enum { M_IDLE, M_HOLD, M_FETCH, M_FILL, M_PIPE, M_DRAIN };
  ExpState : enum { X_NONE, X_FLIGHT, X_VALID };

  Mshr : record
    st : MshrState;
    fetched : boolean;
    cnt : Cnt;
    xst : ExpState;
    exp : Cnt;
    q : array[WaitIdx] of Waiter;
    n : WaitCount;
  end;

  Line : record
    valid : boolean;
    page : Page;
    cnt : Cnt;
    dirty : boolean;
  end;

  Pending : record
    valid : boolean;
    page : Page;
    cnt : Cnt;
  end;

  Input : enum { IN_NONE, IN_READ, IN_INC };
  InitState : enum { I_IDLE, I_DROPPED, I_DONE };

var
  chan : record
    valid : boolean;
    op : Op;
    page : Page;
  end;
  s1 : Stage;
  s2 : Stage;
  s3 : Stage;
  ram : Line;
  mshr : array[Page] of Mshr;
  wb : Pending;
  upd : Pending;
  dram : array[Page] of Cnt;
  parent : array[Page] of Cnt;
  sent : Seq;
  tick : boolean;
  init : InitState;

  -- Ghost state
  arrived : array[Page] of Seq;
  answered : array[Page] of Seq;
  count : array[Page] of Cnt;

procedure clear_stage(var s : Stage);
begin
  undefine s;
  s.valid := false;
end;

function at_rest() : boolean;
begin
  if sent != REQUESTS | chan.valid | s1.valid | s2.valid | s3.valid then return false; end;
  if init = I_DROPPED then return false; end;
  if wb.valid | upd.valid then return false; end;
  for p : Page do
    if mshr[p].st != M_IDLE then return false; end;
  end;
  return true;
end;

function drain_in_pipe(p : Page) : boolean;
begin
  return (s1.valid & s1.kind = K_DRAIN & s1.page = p) | (s2.valid & s2.kind = K_DRAIN & s2.page = p);
end;

-- Check that the command over page 0 may drop its block: nothing of the
-- page in the pipeline, the MSHRs, the write-back entry or the walker
function init_may_drop() : boolean;
begin
  if chan.valid & chan.page = 0 then return false; end;
  if (s1.valid & s1.page = 0) | (s2.valid & s2.page = 0) | (s3.valid & s3.page = 0) then
    return false;
  end;
  if (wb.valid & wb.page = 0) | (upd.valid & upd.page = 0) then return false; end;
  return mshr[0].st = M_IDLE;
end;

-- Keep a fill from evicting a block whose waiters are still being answered
function victim_waits(p : Page) : boolean;
begin
  for q : Page do
    if q != p & (mshr[q].st = M_PIPE | mshr[q].st = M_DRAIN) then return true; end;
  end;
  return false;
end;

-- Write the line, answer or file a miss in the last stage
procedure retire(s : Stage);
var p : Page;
begin
  p := s.page;
  if s.refused then
    if s.seq != answered[p] then error "counter answers out of arrival order"; end;
    answered[p] := answered[p] + 1;
  elsif s.kind = K_FILL then
    if init = I_DROPPED & p = 0 then error "dropped block installed again"; end;
    if ram.valid & ram.dirty & ram.page != p then
      assert !wb.valid & !upd.valid "eviction without a free write-back entry";
      wb.valid := true;
      wb.page := ram.page;
      wb.cnt := ram.cnt;
      upd.valid := true;
      upd.page := ram.page;
      upd.cnt := ram.cnt;
    end;
    ram.valid := true;
    ram.page := p;
    ram.cnt := s.cnt;
    ram.dirty := false;
    assert mshr[p].st = M_PIPE "fill without its MSHR";
    mshr[p].st := M_DRAIN;
  elsif s.hit then
    ram.valid := true;
    ram.page := p;
    ram.cnt := s.cnt;
    ram.dirty := s.dirty;
    if s.seq != answered[p] then error "counter answers out of arrival order"; end;
    answered[p] := answered[p] + 1;
    if s.op = OP_READ then
      if s.cnt != count[p] then error "stale counter returned"; end;
    else
      if s.cnt != count[p] + 1 then error "counter value handed out twice"; end;
      count[p] := count[p] + 1;
    end;

    -- Keep the MSHR until its last waiter leaves the pipeline
    if s.kind = K_DRAIN & mshr[p].n = 0 & !drain_in_pipe(p) then
      undefine mshr[p];
      mshr[p].st := M_IDLE;
      mshr[p].n := 0;
      mshr[p].xst := X_NONE;
    end;
  elsif s.join then
    if mshr[p].st = M_IDLE then error "miss joins a free MSHR"; end;
    mshr[p].q[mshr[p].n].op := s.op;
    mshr[p].q[mshr[p].n].seq := s.seq;
    mshr[p].n := mshr[p].n + 1;
  else
    if mshr[p].st != M_IDLE then error "second MSHR for one block"; end;
    mshr[p].st := M_HOLD;
    mshr[p].fetched := false;
    mshr[p].q[0].op := s.op;
    mshr[p].q[0].seq := s.seq;
    mshr[p].n := 1;
    mshr[p].xst := X_FLIGHT;
    mshr[p].exp := parent[p];
  end;
end;

-- Compare tags, increment and look up the MSHRs
procedure decide(var s : Stage; listed : boolean);
var p : Page;
begin
  p := s.page;
  if FORWARD then
    s.hit := ram.valid & ram.page = p;
    if s.hit then
      s.cnt := ram.cnt;
      s.dirty := ram.dirty;
    end;
  end;
  s.join := false;
  s.refused := false;
  if s.kind = K_REQ & INIT_REFUSE & init = I_DROPPED & p = 0 then
    s.hit := false;
    s.refused := true;
  elsif s.kind = K_FILL then
    s.hit := false;
  elsif s.kind = K_DRAIN then
    if !s.hit then error "drained waiter misses"; end;
  elsif (FORWARD & mshr[p].st != M_IDLE) | (!FORWARD & listed) then
    s.hit := false;
    s.join := true;
  end;
  if s.hit & s.op = OP_INC then
    if s.cnt = REQUESTS then error "count bound of the model reached"; end;
    s.cnt := s.cnt + 1;
    s.dirty := true;
  end;
end;

startstate
begin
  undefine chan;
  chan.valid := false;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  undefine ram;
  ram.valid := false;
  for p : Page do
    undefine mshr[p];
    mshr[p].st := M_IDLE;
    mshr[p].n := 0;
    mshr[p].xst := X_NONE;
    dram[p] := 0;
    parent[p] := 0;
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

ruleset input : Input; page : Page; dn : 0..PAGES; wback : boolean; update : boolean;
        command : boolean do
  rule "cycle"
    (input = IN_NONE | (sent < REQUESTS & !chan.valid))
    & (input != IN_NONE | page = 0)
    & (!command | (INIT & (init = I_DROPPED | (init = I_IDLE & init_may_drop()))))
  ==>
  var stall : boolean;
      moved : boolean;
      snap : Line;
      listed : array[Page] of boolean;
      next1 : Stage;
  begin
    -- Drop page 0 without a write-back, or write its new block
    if command then
      if init = I_IDLE then
        if ram.valid & ram.page = 0 then
          undefine ram;
          ram.valid := false;
        end;
        init := I_DROPPED;
      else
        dram[0] := count[0];
        parent[0] := count[0];
        init := I_DONE;
      end;
    end;

    -- Advance the walker, DRAM and write-back
    if update & upd.valid then
      parent[upd.page] := upd.cnt;
      if mshr[upd.page].xst = X_VALID then
        mshr[upd.page].exp := upd.cnt;
      elsif mshr[upd.page].xst = X_FLIGHT & SNOOP_IN_FLIGHT then
        cover "an update meets an expected MAC in flight" mshr[upd.page].exp != upd.cnt;
        mshr[upd.page].exp := upd.cnt;
      end;
      undefine upd;
      upd.valid := false;
    end;
    if wback & wb.valid then
      dram[wb.page] := wb.cnt;
      undefine wb;
      wb.valid := false;
    end;
    if dn > 0 then
      if mshr[dn - 1].st = M_FETCH & !mshr[dn - 1].fetched then
        mshr[dn - 1].fetched := true;
        mshr[dn - 1].cnt := dram[dn - 1];
      end;
    end;
    for p : Page do
      if mshr[p].xst = X_FLIGHT then mshr[p].xst := X_VALID; end;
      if mshr[p].st = M_HOLD then
        if !(wb.valid & wb.page = p) & !(upd.valid & upd.page = p) then
          mshr[p].st := M_FETCH;
        end;
      end;
      if mshr[p].st = M_FETCH & mshr[p].fetched & mshr[p].xst = X_VALID then
        if mshr[p].cnt != mshr[p].exp then error "false mismatch on a counter block"; end;
        mshr[p].st := M_FILL;
      end;
    end;

    -- Advance the pipeline
    stall := s3.valid & s3.kind = K_FILL & ram.valid & ram.dirty & ram.page != s3.page
             & (wb.valid | upd.valid);
    if !stall then
      -- Sample the RAM and the MSHRs before this cycle's writes, since a
      -- read and a write of one address in one cycle return the old data
      snap := ram;
      for p : Page do
        listed[p] := mshr[p].st != M_IDLE;
      end;
      if s3.valid then retire(s3); end;
      s3 := s2;
      if s3.valid then decide(s3, listed[s3.page]); end;
      s2 := s1;
      if s2.valid then
        s2.hit := snap.valid & snap.page = s2.page;
        if s2.hit then
          s2.cnt := snap.cnt;
          s2.dirty := snap.dirty;
        end;
      end;

      -- Issue a fill, else a drained waiter, else a new request
      clear_stage(next1);
      moved := false;
      for p : Page do
        if !moved & mshr[p].st = M_FILL & !victim_waits(p) then
          next1.valid := true;
          next1.kind := K_FILL;
          next1.page := p;
          next1.cnt := mshr[p].cnt;
          mshr[p].st := M_PIPE;
          mshr[p].xst := X_NONE;
          undefine mshr[p].exp;
          moved := true;
        end;
      end;
      for p : Page do
        if !moved & mshr[p].st = M_DRAIN & mshr[p].n > 0 then
          next1.valid := true;
          next1.kind := K_DRAIN;
          next1.page := p;
          next1.op := mshr[p].q[0].op;
          next1.seq := mshr[p].q[0].seq;
          for j : WaitIdx do
            if j + 1 < mshr[p].n then mshr[p].q[j] := mshr[p].q[j + 1]; end;
          end;
          mshr[p].n := mshr[p].n - 1;
          undefine mshr[p].q[mshr[p].n];
          moved := true;
        end;
      end;
      if !moved & chan.valid then
        next1.valid := true;
        next1.kind := K_REQ;
        next1.page := chan.page;
        next1.op := chan.op;
        next1.seq := arrived[chan.page];
        arrived[chan.page] := arrived[chan.page] + 1;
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

invariant "a dirty block has one owner"
  !(ram.valid & wb.valid & ram.page = wb.page);

invariant "blocks and the tree are current at rest"
  at_rest() ->
  forall p : Page do
    ((ram.valid & ram.page = p) -> ram.cnt = count[p])
    & (!(ram.valid & ram.page = p) -> (dram[p] = count[p] & parent[p] = dram[p]))
  endforall;
