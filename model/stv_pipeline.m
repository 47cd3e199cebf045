-- ============================================================================
-- stv_pipeline.m  L1 snoop, commit, abort and fill pipeline by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size
-- ----------------------------------------------------------------------------

const
  -- Run: 0 one line with escalation, 1 two lines with victim eviction
  SCENARIO     : 0;

  THREAD_COUNT : 2;
  LINE_COUNT   : 1;
  WINDOW_LEN   : 1;
  ESCALATION   : SCENARIO = 0;
  SHARED_SNOOP : SCENARIO = 0;
  PLAIN_ACCESS : SCENARIO = 0;
  REMOTE_WRITES : false;
  SEQ_TOGGLE    : false;

type
  thread_t : 0..THREAD_COUNT-1;
  line_t   : 0..LINE_COUNT-1;
  value_t  : 0..1;
  seq_t    : 0..1;
  window_t : 0..WINDOW_LEN;

  thr_state_t : enum { T_IDLE, T_ACTIVE, T_DOOMED };
  win_state_t : enum { W_CLOSED, W_OPEN, W_EXPIRED };
  snp_op_t    : enum { SNP_SHARED, SNP_INV };
  snp_phase_t : enum { SP_NONE, SP_QUEUED, SP_LOOKUP, SP_DECIDE, SP_ACTION };
  park_t      : enum { PK_SNOOP, PK_ABORT, PK_HOLD, PK_COPY, PK_MISS, PK_SDB };

  -- The set has one way, so every fill of the other line evicts
  way_t : record
    valid : boolean;
    tag   : line_t;
    excl  : boolean;
    dirty : boolean;
    data  : value_t;
    r     : array[thread_t] of boolean;
    w     : array[thread_t] of boolean;
  end;

  access_t : record
    valid   : boolean;
    thread  : thread_t;
    line    : line_t;
    tracked : boolean;
  end;

  parked_t : record
    valid   : boolean;
    line    : line_t;
    tracked : boolean;
    cause   : park_t;
  end;

  sdb_t : record
    valid   : boolean;
    thread  : thread_t;
    line    : line_t;
    tracked : boolean;
    data    : value_t;
  end;

  vb_t : record
    valid     : boolean;
    line      : line_t;
    owner     : thread_t;
    committed : boolean;
    data      : value_t;
  end;

  wb_kind_t   : enum { WB_FULL, WB_KEEP_EXCL, WB_KEEP_SHARED };

  wbb_t : record
    valid : boolean;
    kind  : wb_kind_t;
    line  : line_t;
    data  : value_t;
    stale : boolean;
  end;

  mshr_t : record
    valid   : boolean;
    line    : line_t;
    excl    : boolean;
    thread  : thread_t;
    load    : boolean;
    tracked : boolean;
    seq     : seq_t;
    filled  : boolean;
    data    : value_t;
  end;

  snoop_t : record
    phase : snp_phase_t;
    op    : snp_op_t;
    retry : boolean;
  end;

  thr_t : record
    state     : thr_state_t;
    seq       : seq_t;
    abort_req : boolean;
    commit    : boolean;
    escalated : boolean;
    window    : win_state_t;
    left      : window_t;
  end;

  -- Home node view of this L1, and the ghost serial image
  home_t : record
    mem   : value_t;
    held  : boolean;
    owner : boolean;
  end;

  state_t : record
    way    : way_t;
    sig    : array[thread_t] of array[line_t] of boolean;
    vb     : vb_t;
    wbb    : wbb_t;
    mshr   : mshr_t;
    sdb    : sdb_t;
    ld1    : access_t;
    ld2    : access_t;
    st1    : access_t;
    st2    : access_t;
    park   : array[thread_t] of parked_t;
    snoop  : array[line_t] of snoop_t;
    thr    : array[thread_t] of thr_t;
    home   : array[line_t] of home_t;
  end;

var
  s        : state_t;
  g_commit : array[line_t] of value_t;
  g_read   : array[thread_t] of array[line_t] of boolean;
  g_write  : array[thread_t] of array[line_t] of boolean;
  g_stale  : array[thread_t] of boolean;

-- ----------------------------------------------------------------------------
-- Clears
-- ----------------------------------------------------------------------------

procedure clear_access(var a : access_t);
begin
  a.valid := false;
  undefine a.thread;
  undefine a.line;
  undefine a.tracked;
end;

procedure clear_parked(var p : parked_t);
begin
  p.valid := false;
  undefine p.line;
  undefine p.tracked;
  undefine p.cause;
end;

procedure clear_way(var w : way_t);
begin
  w.valid := false;
  undefine w.tag;
  undefine w.excl;
  undefine w.dirty;
  undefine w.data;
  for t : thread_t do
    w.r[t] := false;
    w.w[t] := false;
  end;
end;

procedure clear_sdb(var b : sdb_t);
begin
  b.valid := false;
  undefine b.thread;
  undefine b.line;
  undefine b.tracked;
  undefine b.data;
end;

procedure clear_vb(var v : vb_t);
begin
  v.valid := false;
  undefine v.line;
  undefine v.owner;
  undefine v.committed;
  undefine v.data;
end;

procedure clear_wbb(var b : wbb_t);
begin
  b.valid := false;
  undefine b.kind;
  undefine b.line;
  undefine b.data;
  b.stale := false;
end;

procedure clear_mshr(var m : mshr_t);
begin
  m.valid := false;
  undefine m.line;
  undefine m.excl;
  undefine m.thread;
  undefine m.load;
  undefine m.tracked;
  undefine m.seq;
  m.filled := false;
  undefine m.data;
end;

procedure clear_ghost(t : thread_t);
begin
  for x : line_t do
    g_read[t][x] := false;
    g_write[t][x] := false;
  end;
  g_stale[t] := false;
end;

-- ----------------------------------------------------------------------------
-- Lookups on the old state
-- ----------------------------------------------------------------------------

function way_hit(o : state_t; x : line_t) : boolean;
begin
  return o.way.valid & o.way.tag = x;
end;

function vb_spec(o : state_t; x : line_t; t : thread_t) : boolean;
begin
  return o.vb.valid & o.vb.line = x & o.vb.owner = t & !o.vb.committed;
end;

function pipe_match(a : access_t; x : line_t; t : thread_t) : boolean;
begin
  return a.valid & a.line = x & a.thread = t & a.tracked;
end;

-- Thread t's write set on x, counting stores between lookup and flop write
function in_write(o : state_t; x : line_t; t : thread_t) : boolean;
begin
  return (way_hit(o, x) & o.way.w[t]) | vb_spec(o, x, t)
       | pipe_match(o.st1, x, t) | pipe_match(o.st2, x, t)
       | (o.sdb.valid & o.sdb.line = x & o.sdb.thread = t & o.sdb.tracked);
end;

-- Thread t's read set on x, counting loads between lookup and response
function in_read(o : state_t; x : line_t; t : thread_t) : boolean;
begin
  return (way_hit(o, x) & o.way.r[t]) | o.sig[t][x]
       | pipe_match(o.ld1, x, t) | pipe_match(o.ld2, x, t);
end;

-- Sets after lookup only, for the invariant
function set_write(o : state_t; x : line_t; t : thread_t) : boolean;
begin
  return (way_hit(o, x) & o.way.w[t]) | vb_spec(o, x, t) | pipe_match(o.st2, x, t)
       | (o.sdb.valid & o.sdb.line = x & o.sdb.thread = t & o.sdb.tracked);
end;

function set_read(o : state_t; x : line_t; t : thread_t) : boolean;
begin
  return (way_hit(o, x) & o.way.r[t]) | o.sig[t][x] | pipe_match(o.ld2, x, t);
end;

-- A thread with an abort requested but not yet performed still conflicts
function live(o : state_t; t : thread_t) : boolean;
begin
  return o.thr[t].state = T_ACTIVE;
end;

-- Snoop holds the line and set from lookup until its action
function interlocked(o : state_t; x : line_t) : boolean;
begin
  return o.snoop[x].phase = SP_LOOKUP | o.snoop[x].phase = SP_DECIDE
       | o.snoop[x].phase = SP_ACTION;
end;

function set_interlocked(o : state_t) : boolean;
begin
  return exists x : line_t do interlocked(o, x) end;
end;

function held_by_window(o : state_t; t : thread_t) : boolean;
begin
  return o.thr[t].escalated & o.thr[t].window != W_EXPIRED;
end;

function store_pending(o : state_t; t : thread_t) : boolean;
begin
  return (o.st1.valid & o.st1.thread = t) | (o.st2.valid & o.st2.thread = t)
       | o.park[t].valid | (o.sdb.valid & o.sdb.thread = t);
end;

function load_pending(o : state_t; t : thread_t) : boolean;
begin
  return (o.ld1.valid & o.ld1.thread = t) | (o.ld2.valid & o.ld2.thread = t)
       | (o.mshr.valid & o.mshr.load & o.mshr.thread = t);
end;

-- Committed image of x, and its pre-transaction image under a write set
function image(o : state_t; x : line_t) : value_t;
begin
  if o.sdb.valid & o.sdb.line = x & !o.sdb.tracked then
    return o.sdb.data;
  elsif way_hit(o, x) & o.way.dirty then
    return o.way.data;
  elsif o.vb.valid & o.vb.line = x & o.vb.committed then
    return o.vb.data;
  elsif o.wbb.valid & o.wbb.line = x & !o.wbb.stale then
    return o.wbb.data;
  else
    return o.home[x].mem;
  end;
end;

function any_write(o : state_t; x : line_t) : boolean;
begin
  return exists t : thread_t do
    (way_hit(o, x) & o.way.w[t]) | vb_spec(o, x, t)
    | (o.sdb.valid & o.sdb.line = x & o.sdb.tracked)
  end;
end;

-- ----------------------------------------------------------------------------
-- Actions on the new state
-- ----------------------------------------------------------------------------

procedure request_abort(t : thread_t);
begin
  s.thr[t].abort_req := true;
end;

-- Conflict with thread t: open or use the window, else request t's abort
function resolve_conflict(o : state_t; t : thread_t) : boolean;
begin
  if held_by_window(o, t) then
    if s.thr[t].window = W_CLOSED then
      s.thr[t].window := W_OPEN;
      s.thr[t].left := WINDOW_LEN;
    end;
    return true;
  end;
  request_abort(t);
  return false;
end;

procedure park(t : thread_t; a : access_t; cause : park_t);
begin
  assert !s.park[t].valid "store queue overflow";
  s.park[t].valid := true;
  s.park[t].line := a.line;
  s.park[t].tracked := a.tracked;
  s.park[t].cause := cause;
end;

procedure mark_stale(t : thread_t; x : line_t);
begin
  for u : thread_t do
    if u != t & (g_read[u][x] | g_write[u][x]) then
      g_stale[u] := true;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  clear_way(s.way);
  clear_vb(s.vb);
  clear_wbb(s.wbb);
  clear_mshr(s.mshr);
  clear_sdb(s.sdb);
  clear_access(s.ld1);
  clear_access(s.ld2);
  clear_access(s.st1);
  clear_access(s.st2);
  for t : thread_t do
    clear_parked(s.park[t]);
    for x : line_t do
      s.sig[t][x] := false;
    end;
    s.thr[t].state := T_IDLE;
    s.thr[t].seq := 0;
    s.thr[t].abort_req := false;
    s.thr[t].commit := false;
    s.thr[t].escalated := false;
    s.thr[t].window := W_CLOSED;
    s.thr[t].left := 0;
    clear_ghost(t);
  end;
  for x : line_t do
    s.snoop[x].phase := SP_NONE;
    undefine s.snoop[x].op;
    s.snoop[x].retry := false;
    s.home[x].mem := 0;
    s.home[x].held := false;
    s.home[x].owner := false;
    g_commit[x] := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Inputs between clocks
-- ----------------------------------------------------------------------------

-- Home node snoops a line it records here, never during this L1's own request
ruleset x : line_t; op : snp_op_t do
  rule "snoop arrives"
    (SHARED_SNOOP | op = SNP_INV) & s.snoop[x].phase = SP_NONE & s.home[x].held
    & !(s.mshr.valid & s.mshr.line = x)
  ==>
  begin
    s.snoop[x].phase := SP_QUEUED;
    s.snoop[x].op := op;
    s.snoop[x].retry := false;
  end;
end;

-- Another agent commits a write to a line this L1 no longer holds
ruleset x : line_t do
  rule "remote write"
    REMOTE_WRITES & !s.home[x].held & !(s.mshr.valid & s.mshr.line = x)
    & !(s.wbb.valid & s.wbb.line = x)
  ==>
  begin
    s.home[x].mem := 1 - s.home[x].mem;
    g_commit[x] := s.home[x].mem;
    for t : thread_t do
      if g_read[t][x] | g_write[t][x] then
        g_stale[t] := true;
      end;
    end;
  end;
end;

rule "fill arrives"
  s.mshr.valid & !s.mshr.filled & !(s.wbb.valid & s.wbb.line = s.mshr.line)
  & s.snoop[s.mshr.line].phase = SP_NONE
==>
begin
  s.mshr.filled := true;
  s.mshr.data := s.home[s.mshr.line].mem;
  s.home[s.mshr.line].held := true;
  s.home[s.mshr.line].owner := s.mshr.excl;
end;

rule "writeback comp"
  s.wbb.valid
==>
begin
  if s.home[s.wbb.line].owner then
    s.home[s.wbb.line].mem := s.wbb.data;
    if s.wbb.kind = WB_FULL then
      s.home[s.wbb.line].owner := false;
      s.home[s.wbb.line].held := false;
    elsif s.wbb.kind = WB_KEEP_SHARED then
      s.home[s.wbb.line].owner := false;
    end;
  end;
  clear_wbb(s.wbb);
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

-- Core input: 0 none, 1 load, 2 store, 3 TXBEGIN, 4 TXBEGIN escalated, 5 TXEND
ruleset op : 0..5; t : thread_t; x : line_t do
  rule "clock"
    (op = 0 -> (t = 0 & x = 0))
    & ((op >= 3) -> x = 0)
    & (op = 3 -> s.thr[t].state = T_IDLE)
    & (op = 4 -> (ESCALATION & t = 0 & s.thr[t].state = T_IDLE))
    & (op = 5 -> (s.thr[t].state != T_IDLE & !s.thr[t].commit
                  & !store_pending(s, t) & !load_pending(s, t)))
    & (op = 2 -> (!s.park[t].valid & !(s.st1.valid & s.st1.thread = t)
                  & !(s.st2.valid & s.st2.thread = t)))
    & (op = 1 -> !s.ld1.valid)
    & ((op = 1 | op = 2) -> (PLAIN_ACCESS | s.thr[t].state != T_IDLE))
  ==>
  var o : state_t;
      a : access_t;
      hold : boolean;
      ok : boolean;
      v : value_t;
      replay : boolean;
      flash : boolean;
  begin
    o := s;
    flash := false;

    -- Commit and abort sequencer
    for u : thread_t do
      if o.thr[u].abort_req then
        s.thr[u].abort_req := false;
        if o.thr[u].state = T_ACTIVE then
          flash := true;
          if o.way.valid & o.way.w[u] then
            clear_way(s.way);
          else
            s.way.r[u] := false;
          end;
          for y : line_t do
            s.sig[u][y] := false;
          end;
          if o.vb.valid & o.vb.owner = u & !o.vb.committed then
            clear_vb(s.vb);
          end;
          if o.sdb.valid & o.sdb.thread = u & o.sdb.tracked then
            clear_sdb(s.sdb);
          end;
          if o.park[u].valid & o.park[u].tracked then
            clear_parked(s.park[u]);
          end;
          if o.mshr.valid & o.mshr.thread = u then
            s.mshr.tracked := false;
          end;
          -- A pending TXEND is answered ABORTED and closes the transaction
          if o.thr[u].commit then
            s.thr[u].state := T_IDLE;
            s.thr[u].escalated := false;
            s.thr[u].window := W_CLOSED;
            s.thr[u].left := 0;
          else
            s.thr[u].state := T_DOOMED;
          end;
          s.thr[u].commit := false;
          clear_ghost(u);
        end;
      elsif o.thr[u].commit & !o.park[u].valid
            & !(o.sdb.valid & o.sdb.thread = u) then
        assert !g_stale[u] "commit of a transaction that is not serializable";
        flash := true;
        for y : line_t do
          if (way_hit(o, y) & o.way.w[u]) | vb_spec(o, y, u) then
            if way_hit(o, y) then
              g_commit[y] := o.way.data;
            else
              g_commit[y] := o.vb.data;
            end;
            mark_stale(u, y);
            if o.wbb.valid & o.wbb.line = y then
              s.wbb.stale := true;
            end;
          end;
          s.sig[u][y] := false;
        end;
        s.way.r[u] := false;
        s.way.w[u] := false;
        if o.vb.valid & o.vb.owner = u & !o.vb.committed then
          s.vb.committed := true;
        end;
        s.thr[u].state := T_IDLE;
        s.thr[u].commit := false;
        s.thr[u].escalated := false;
        s.thr[u].window := W_CLOSED;
        s.thr[u].left := 0;
        clear_ghost(u);
      end;

      -- Window counts down from the first conflict
      if o.thr[u].window = W_OPEN then
        if o.thr[u].left = 1 then
          s.thr[u].window := W_EXPIRED;
          s.thr[u].left := 0;
        else
          s.thr[u].left := o.thr[u].left - 1;
        end;
      end;
    end;

    -- Snoop action after the abort it requested has resolved
    for y : line_t do
      if o.snoop[y].phase = SP_ACTION
         & !(exists u : thread_t do o.thr[u].abort_req end)
         & !(o.sdb.valid & o.sdb.line = y) then
        s.snoop[y].phase := SP_NONE;
        undefine s.snoop[y].op;
        if o.snoop[y].retry then
          s.snoop[y].retry := false;
        else
          ok := false;
          if way_hit(o, y) then
            assert !o.way.w[0] & !o.way.w[1] "snoop data from a write-set line";
            v := o.way.data;
            ok := true;
            if o.snoop[y].op = SNP_INV then
              clear_way(s.way);
            else
              s.way.excl := false;
              s.way.dirty := false;
            end;
          elsif o.vb.valid & o.vb.line = y then
            assert o.vb.committed "snoop data from a speculative victim";
            v := o.vb.data;
            ok := true;
            clear_vb(s.vb);
          elsif o.wbb.valid & o.wbb.line = y & !o.wbb.stale then
            v := o.wbb.data;
            ok := true;
          end;
          if ok then
            assert v = g_commit[y] "snoop answered with data that is not committed";
            s.home[y].mem := v;
          end;
          s.home[y].owner := false;
          if o.snoop[y].op = SNP_INV then
            s.home[y].held := false;
          end;
        end;
      end;
    end;

    -- Snoop decision in the second lookup cycle
    for y : line_t do
      if o.snoop[y].phase = SP_DECIDE then
        s.snoop[y].phase := SP_ACTION;
        for u : thread_t do
          if live(o, u)
             & (in_write(o, y, u) | (o.snoop[y].op = SNP_INV & in_read(o, y, u))) then
            if resolve_conflict(o, u) then
              s.snoop[y].retry := true;
            end;
          end;
        end;
      elsif o.snoop[y].phase = SP_LOOKUP then
        s.snoop[y].phase := SP_DECIDE;
      end;
    end;

    -- One snoop per cycle from the queue
    ok := false;
    for y : line_t do
      if !ok & o.snoop[y].phase = SP_QUEUED then
        s.snoop[y].phase := SP_LOOKUP;
        ok := true;
      end;
    end;

    -- Load T+2: response
    clear_access(s.ld2);
    if o.ld2.valid then
      a := o.ld2;
      if a.tracked & s.thr[a.thread].state = T_DOOMED then
        -- returns ABORTED
      else
        if o.sdb.valid & o.sdb.line = a.line & (o.sdb.thread = a.thread | !o.sdb.tracked) then
          v := o.sdb.data;
        elsif way_hit(o, a.line) then
          v := o.way.data;
        else
          assert vb_spec(o, a.line, a.thread) | (o.vb.valid & o.vb.line = a.line)
            "load hit lost between lookup and data read";
          v := o.vb.data;
        end;
        if !(a.tracked & g_write[a.thread][a.line]) then
          assert v = g_commit[a.line] "load returned data that is not committed";
        end;
        if a.tracked then
          g_read[a.thread][a.line] := true;
        end;
      end;
    end;

    -- Load T+1: lookup, conflict and R
    clear_access(s.ld1);
    if o.ld1.valid then
      a := o.ld1;
      replay := false;
      if a.tracked & o.thr[a.thread].state != T_ACTIVE then
        replay := true;
      elsif interlocked(o, a.line) then
        replay := true;
      else
        for u : thread_t do
          if u != a.thread & live(o, u) & in_write(o, a.line, u) then
            hold := resolve_conflict(o, u);
            replay := true;
          end;
        end;
      end;
      if !replay then
        if way_hit(o, a.line) | (o.vb.valid & o.vb.line = a.line) then
          if a.tracked & s.thr[a.thread].state = T_ACTIVE then
            if way_hit(o, a.line) then
              s.way.r[a.thread] := true;
            else
              s.sig[a.thread][a.line] := true;
            end;
          end;
          s.ld2 := a;
        elsif !o.mshr.valid & !(o.wbb.valid & o.wbb.line = a.line) then
          s.mshr.valid := true;
          s.mshr.line := a.line;
          s.mshr.excl := false;
          s.mshr.thread := a.thread;
          s.mshr.load := true;
          s.mshr.tracked := a.tracked;
          s.mshr.seq := o.thr[a.thread].seq;
          s.mshr.filled := false;
        end;
      end;
    end;

    -- Store S2: flop write and store data buffer
    clear_access(s.st2);
    if o.st2.valid then
      a := o.st2;
      if a.tracked & s.thr[a.thread].state != T_ACTIVE then
        -- dropped by the abort
      elsif !(way_hit(s, a.line) & s.way.excl) | s.sdb.valid then
        park(a.thread, a, PK_SDB);
      else
        s.sdb.valid := true;
        s.sdb.thread := a.thread;
        s.sdb.line := a.line;
        s.sdb.tracked := a.tracked;
        s.sdb.data := 1 - image(o, a.line);
        s.way.dirty := true;
        if a.tracked then
          s.way.w[a.thread] := true;
          g_write[a.thread][a.line] := true;
        else
          g_commit[a.line] := s.sdb.data;
          mark_stale(a.thread, a.line);
          if o.wbb.valid & o.wbb.line = a.line then
            s.wbb.stale := true;
          end;
        end;
      end;
    end;

    -- Store S1: lookup and conflict, or park
    clear_access(s.st1);
    if o.st1.valid then
      a := o.st1;
      replay := false;
      if a.tracked & o.thr[a.thread].state != T_ACTIVE then
        replay := true;
      elsif interlocked(o, a.line) then
        park(a.thread, a, PK_SNOOP);
        replay := true;
      else
        for u : thread_t do
          if u != a.thread & live(o, u)
             & (in_write(o, a.line, u) | in_read(o, a.line, u)) & !replay then
            if resolve_conflict(o, u) then
              park(a.thread, a, PK_HOLD);
            else
              park(a.thread, a, PK_ABORT);
            end;
            replay := true;
          end;
        end;
      end;
      if !replay & o.vb.valid & o.vb.line = a.line then
        -- Owner's store to its own victim is a write-set hit; a committed
        -- victim must drain before the line is requested again
        if !(a.tracked & o.vb.owner = a.thread & !o.vb.committed) then
          park(a.thread, a, PK_MISS);
        end;
        replay := true;
      end;
      if !replay then
        if !way_hit(o, a.line) | !o.way.excl then
          park(a.thread, a, PK_MISS);
          if !o.mshr.valid & !(o.wbb.valid & o.wbb.line = a.line) then
            s.mshr.valid := true;
            s.mshr.line := a.line;
            s.mshr.excl := true;
            s.mshr.thread := a.thread;
            s.mshr.load := false;
            s.mshr.tracked := a.tracked;
            s.mshr.seq := o.thr[a.thread].seq;
            s.mshr.filled := false;
          end;
        elsif a.tracked & o.way.dirty & !o.way.w[a.thread] then
          park(a.thread, a, PK_COPY);
        else
          s.st2 := a;
        end;
      end;
    end;

    -- Clean copy into the writeback buffer
    for u : thread_t do
      if o.park[u].valid & o.park[u].cause = PK_COPY & !o.wbb.valid & !s.wbb.valid
         & !(o.sdb.valid & o.sdb.line = o.park[u].line)
         & !(o.st2.valid & o.st2.line = o.park[u].line)
         & way_hit(s, o.park[u].line) & s.way.dirty then
        s.wbb.valid := true;
        s.wbb.kind := WB_KEEP_EXCL;
        s.wbb.line := o.park[u].line;
        s.wbb.data := s.way.data;
        s.wbb.stale := false;
        s.way.dirty := false;
      end;
    end;

    -- Fill install with victim eviction, outside any snoop interlock
    -- Install also waits while a load or store between lookup and its use holds the victim
    -- and skips a cycle with a commit or abort flash
    if o.mshr.valid & o.mshr.filled & !set_interlocked(o) & !o.sdb.valid & !flash
       & !(o.way.valid & o.way.tag != o.mshr.line
           & ((o.ld1.valid & o.ld1.line = o.way.tag) | (o.ld2.valid & o.ld2.line = o.way.tag)
              | (o.st1.valid & o.st1.line = o.way.tag) | (o.st2.valid & o.st2.line = o.way.tag))) then
      ok := true;
      if way_hit(o, o.mshr.line) then
        -- upgrade of the line already here
      elsif o.way.valid then
        if o.way.w[0] | o.way.w[1] then
          if o.vb.valid & !o.vb.committed then
            -- Capacity abort, sparing the token holder when the other owns the entry
            ok := false;
            for u : thread_t do
              if o.way.w[u] & live(o, u) then
                if o.thr[u].escalated & o.vb.owner != u then
                  request_abort(o.vb.owner);
                else
                  request_abort(u);
                end;
              end;
            end;
          elsif o.vb.valid then
            ok := false;
          else
            s.vb.valid := true;
            s.vb.line := o.way.tag;
            s.vb.owner := o.way.w[1] ? 1 : 0;
            s.vb.committed := false;
            s.vb.data := o.way.data;
          end;
        elsif o.way.dirty then
          if o.wbb.valid | s.wbb.valid then
            ok := false;
          else
            s.wbb.valid := true;
            s.wbb.kind := (o.way.r[0] | o.way.r[1]) ? WB_KEEP_SHARED : WB_FULL;
            s.wbb.line := o.way.tag;
            s.wbb.data := o.way.data;
            s.wbb.stale := false;
          end;
        end;
        if ok then
          for u : thread_t do
            if o.way.r[u] then
              s.sig[u][o.way.tag] := true;
            end;
          end;
        end;
      end;
      if ok then
        if !way_hit(o, o.mshr.line) then
          clear_way(s.way);
          s.way.valid := true;
          s.way.tag := o.mshr.line;
          s.way.dirty := false;
          s.way.data := o.mshr.data;
          s.way.excl := o.mshr.excl;
        elsif o.mshr.excl then
          s.way.excl := true;
        end;
        if o.mshr.tracked & s.thr[o.mshr.thread].state = T_ACTIVE
           & s.thr[o.mshr.thread].seq = o.mshr.seq then
          -- A store target sets W only when it replays through S1 and S2
          if o.mshr.load then
            s.way.r[o.mshr.thread] := true;
            assert s.way.data = g_commit[o.mshr.line] "fill returned stale data";
            g_read[o.mshr.thread][o.mshr.line] := true;
          end;
        end;
        clear_mshr(s.mshr);
      end;
    end;

    -- Committed victim drains through the writeback buffer
    if o.vb.valid & o.vb.committed & s.vb.valid & !o.wbb.valid & !s.wbb.valid
       & !(o.ld1.valid & o.ld1.line = o.vb.line) & !(o.ld2.valid & o.ld2.line = o.vb.line) then
      s.wbb.valid := true;
      s.wbb.kind := WB_FULL;
      s.wbb.line := o.vb.line;
      s.wbb.data := o.vb.data;
      s.wbb.stale := false;
      clear_vb(s.vb);
    end;

    -- Store data buffer drains when the load pipe leaves the bank free
    if s.sdb.valid & o.sdb.valid & !o.ld2.valid then
      assert way_hit(s, s.sdb.line) "store data buffer entry without its line";
      s.way.data := s.sdb.data;
      clear_sdb(s.sdb);
    end;

    -- Parked stores replay when their cause has ended
    for u : thread_t do
      if o.park[u].valid & s.park[u].valid & !s.st1.valid & op != 2 then
        if o.park[u].tracked & s.thr[u].state != T_ACTIVE then
          clear_parked(s.park[u]);
        else
          switch o.park[u].cause
          case PK_SNOOP:
            replay := !interlocked(o, o.park[u].line);
          case PK_ABORT:
            replay := !(exists w : thread_t do o.thr[w].abort_req end);
          case PK_HOLD:
            replay := !(exists w : thread_t do w != u & held_by_window(o, w)
                                              & o.thr[w].state = T_ACTIVE end);
          case PK_COPY:
            replay := !(way_hit(o, o.park[u].line) & o.way.dirty);
          case PK_MISS:
            replay := !o.mshr.valid;
          case PK_SDB:
            replay := !o.sdb.valid;
          end;
          if replay then
            s.st1.valid := true;
            s.st1.thread := u;
            s.st1.line := o.park[u].line;
            s.st1.tracked := o.park[u].tracked;
            clear_parked(s.park[u]);
          end;
        end;
      end;
    end;

    -- Core issue
    switch op
    case 1:
      if !s.ld1.valid then
        s.ld1.valid := true;
        s.ld1.thread := t;
        s.ld1.line := x;
        s.ld1.tracked := s.thr[t].state != T_IDLE;
      end;
    case 2:
      assert !s.st1.valid "store port accepted two stores";
      s.st1.valid := true;
      s.st1.thread := t;
      s.st1.line := x;
      s.st1.tracked := s.thr[t].state != T_IDLE;
    case 3, 4:
      s.thr[t].state := T_ACTIVE;
      if SEQ_TOGGLE then
        s.thr[t].seq := 1 - s.thr[t].seq;
      end;
      s.thr[t].escalated := op = 4;
      s.thr[t].window := W_CLOSED;
      s.thr[t].left := 0;
      clear_ghost(t);
    case 5:
      if s.thr[t].state = T_ACTIVE then
        s.thr[t].commit := true;
      else
        s.thr[t].state := T_IDLE;
        s.thr[t].escalated := false;
        s.thr[t].window := W_CLOSED;
        s.thr[t].left := 0;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- A conflict between the threads' sets always has an abort on its way
invariant "no conflict between lookup and flop write"
  forall x : line_t do forall t : thread_t do forall u : thread_t do
    (t != u & s.thr[t].state = T_ACTIVE & s.thr[u].state = T_ACTIVE
     & set_write(s, x, t) & (set_write(s, x, u) | set_read(s, x, u)))
    -> (s.thr[t].abort_req | s.thr[u].abort_req)
  end end end;

invariant "committed image is the serial image"
  forall x : line_t do
    !any_write(s, x) -> image(s, x) = g_commit[x]
  end;

-- The image under a write set is what an abort leaves behind
invariant "pre-transaction image kept under a write set"
  forall x : line_t do
    any_write(s, x)
    -> ((s.wbb.valid & s.wbb.line = x & !s.wbb.stale) ? s.wbb.data : s.home[x].mem)
       = g_commit[x]
  end;

invariant "one way for the set"
  s.vb.valid -> !(s.way.valid & s.way.tag = s.vb.line);

liveness "transactions can end and the pipeline drains"
  forall t : thread_t do s.thr[t].state = T_IDLE & !s.park[t].valid end
  & !s.mshr.valid & !s.sdb.valid;
