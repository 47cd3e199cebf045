-- ============================================================================
-- stv_escalation.m  Escalation token and RETRY window across two lines
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and rules
-- ----------------------------------------------------------------------------

const
  CACHE_COUNT     : 3;
  LINE_COUNT      : 2;
  ACTIVE_LIMIT    : 3;

  -- L1 never evicts a shared line while its UPGRADE is outstanding
  RULE_UPGRADE_LINE_KEPT : true;

  -- Run: 0 escalation and RETRY, 1 the same with one timeout and one lost
  -- RETRY answer, 2 escalation and RETRY without writebacks by the holder
  SCENARIO : 0;

  -- Parts that a smaller run can leave out
  DROPS        : true;
  HOLDER_WB    : SCENARIO != 2;
  OTHER_DATA   : true;

  TIMEOUT_BUDGET : SCENARIO = 1 ? 1 : 0;
  LOSS_BUDGET    : SCENARIO = 1 ? 1 : 0;

  -- Without faults an answer and a TOKEN_REL commute with every other step,
  -- so they can take effect in the step that sends them
  ANSWERS_IN_FLIGHT : SCENARIO = 1;
  RELEASE_IN_FLIGHT : SCENARIO = 1;

type
  cache_t : scalarset(CACHE_COUNT);
  line_t  : scalarset(LINE_COUNT);
  value_t : 0..1;
  gen_t   : 0..1;

  l1_state_t   : enum { L1_I, L1_S, L1_E, L1_M };
  req_op_t     : enum { RD_SHARED, RD_UNIQUE, UPGRADE };
  rsp_op_t     : enum { DATA_S, DATA_E, GRANT_E, RSP_RETRY };
  snp_op_t     : enum { SNP_SHARED, SNP_INV };
  srsp_op_t    : enum { ACK, ACK_DATA, SRSP_RETRY };
  wb_kind_t    : enum { WB_KEEP_EXCL, WB_KEEP_SHARED };
  tx_state_t   : enum { TX_IDLE, TX_TOKEN_WAIT, TX_ACTIVE, TX_DOOMED };
  mshr_state_t : enum { MSHR_IDLE, MSHR_WAIT, MSHR_GOT, MSHR_BACKOFF };
  tok_state_t  : enum { TOK_NONE, TOK_ACQ, TOK_HELD, TOK_REL };
  tok_op_t     : enum { TOKEN_ACQ, TOKEN_REL };
  window_t     : enum { WIN_CLOSED, WIN_OPEN, WIN_SHUT };

  -- L1 line with the transaction bits of the modelled thread
  line_rec_t : record
    state : l1_state_t;
    data  : value_t;
    r     : boolean;
    w     : boolean;
    sig   : boolean;
  end;

  -- One MSHR, so one transaction id per cache serves both lines
  mshr_t : record
    state  : mshr_state_t;
    line   : line_t;
    op     : req_op_t;
    gen    : gen_t;
    resent : boolean;
    rsp    : rsp_op_t;
    data   : value_t;
  end;

  wb_entry_t : record
    valid : boolean;
    stale : boolean;
    kind  : wb_kind_t;
    line  : line_t;
    data  : value_t;
  end;

  cache_rec_t : record
    line      : array[line_t] of line_rec_t;
    mshr      : mshr_t;
    wb        : wb_entry_t;
    tx        : tx_state_t;
    escalated : boolean;
    window    : window_t;
    tok       : tok_state_t;
  end;

  -- Network slots, one per message that a resource can have in flight
  req_msg_t : record
    valid  : boolean;
    first  : boolean;
    op     : req_op_t;
    line   : line_t;
    resend : boolean;
  end;

  -- An answer names its line only for the value inversion
  rsp_msg_t : record
    valid : boolean;
    op    : rsp_op_t;
    line  : line_t;
    data  : value_t;
  end;

  wb_msg_t : record
    valid : boolean;
    kind  : wb_kind_t;
    line  : line_t;
    data  : value_t;
  end;

  tok_msg_t : record
    valid : boolean;
    op    : tok_op_t;
  end;

  kept_t : record
    valid : boolean;
    op    : rsp_op_t;
    line  : line_t;
    data  : value_t;
  end;

  -- A line is busy from its grant until the requester installs it
  home_line_t : record
    mem    : value_t;
    owned  : boolean;
    owner  : cache_t;
    sharer : array[cache_t] of boolean;
    busy   : boolean;
    req    : cache_t;
  end;

var
  cache : array[cache_t] of cache_rec_t;
  home  : array[line_t] of home_line_t;
  kept  : array[cache_t] of kept_t;

  req_net  : array[cache_t] of array[gen_t] of req_msg_t;
  rsp_net  : array[cache_t] of array[gen_t] of rsp_msg_t;
  wb_net   : array[cache_t] of wb_msg_t;
  tokq_net : array[cache_t] of tok_msg_t;

  tok_held  : boolean;
  tok_owner : cache_t;

  timeouts_left : 0..TIMEOUT_BUDGET;
  losses_left   : 0..LOSS_BUDGET;

  -- Ghost state for the data checks
  g_mem   : array[line_t] of value_t;
  g_read  : array[cache_t] of array[line_t] of boolean;
  g_write : array[cache_t] of array[line_t] of boolean;
  g_stale : array[cache_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function line_valid(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].line[l].state != L1_I;
end;

function mshr_on(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].mshr.state != MSHR_IDLE & cache[c].mshr.line = l;
end;

function wb_holds(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].wb.valid & cache[c].wb.line = l;
end;

-- A cache without the token fills a line only while it holds no other
function may_fill(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].escalated
       | !(exists k : line_t do k != l & cache[c].line[k].state != L1_I end);
end;

-- Nothing of the id is in flight in either direction
function id_quiet(c : cache_t) : boolean;
begin
  return forall g : gen_t do !req_net[c][g].valid & !rsp_net[c][g].valid end;
end;

function cache_busy(c : cache_t) : boolean;
begin
  return cache[c].tx != TX_IDLE | cache[c].wb.valid
       | cache[c].mshr.state != MSHR_IDLE | cache[c].tok != TOK_NONE;
end;

-- At most ACTIVE_LIMIT caches are busy, the others only answer snoops
function may_start(c : cache_t) : boolean;
var n : 0..CACHE_COUNT;
begin
  if cache_busy(c) then
    return true;
  end;
  n := 0;
  for d : cache_t do
    if cache_busy(d) then
      n := n + 1;
    end;
  end;
  return n < ACTIVE_LIMIT;
end;

-- A transaction without the token has no sets, so its TXBEGIN is merged
-- into its first step and its state stays TX_IDLE
function plain_step(c : cache_t) : boolean;
begin
  return cache[c].tx = TX_IDLE & !cache[c].escalated & may_start(c);
end;

procedure check_committed(l : line_t; v : value_t);
begin
  assert v = g_mem[l] "data that is not the last committed value";
end;

procedure clear_line(var x : line_rec_t);
begin
  x.state := L1_I;
  undefine x.data;
  x.r := false;
  x.w := false;
  x.sig := false;
end;

procedure clear_mshr(var m : mshr_t);
begin
  m.state := MSHR_IDLE;
  undefine m.line;
  undefine m.op;
  m.resent := false;
  undefine m.rsp;
  undefine m.data;
end;

procedure clear_wb(var e : wb_entry_t);
begin
  e.valid := false;
  e.stale := false;
  undefine e.kind;
  undefine e.line;
  undefine e.data;
end;

procedure clear_req(var m : req_msg_t);
begin
  m.valid := false;
  m.first := false;
  undefine m.op;
  undefine m.line;
  m.resend := false;
end;

procedure clear_rsp(var m : rsp_msg_t);
begin
  m.valid := false;
  undefine m.op;
  undefine m.line;
  undefine m.data;
end;

procedure clear_wb_msg(var m : wb_msg_t);
begin
  m.valid := false;
  undefine m.kind;
  undefine m.line;
  undefine m.data;
end;

procedure clear_tok_msg(var m : tok_msg_t);
begin
  m.valid := false;
  undefine m.op;
end;

procedure clear_kept(var k : kept_t);
begin
  k.valid := false;
  undefine k.op;
  undefine k.line;
  undefine k.data;
end;

procedure flip(var v : value_t);
begin
  if !isundefined(v) then
    v := 1 - v;
  end;
end;

-- Values of a line are only ever copied, inverted and compared with each
-- other, so every value of the line is inverted whenever its committed value
-- becomes 1. States that differ only by that inversion are then one state.
procedure normalize_line(l : line_t);
begin
  if g_mem[l] = 1 then
    g_mem[l] := 0;
    flip(home[l].mem);
    for c : cache_t do
      flip(cache[c].line[l].data);
      if cache[c].mshr.state != MSHR_IDLE & cache[c].mshr.line = l then
        flip(cache[c].mshr.data);
      end;
      if wb_holds(c, l) then
        flip(cache[c].wb.data);
      end;
      if wb_net[c].valid & wb_net[c].line = l then
        flip(wb_net[c].data);
      end;
      if kept[c].valid & !isundefined(kept[c].line) & kept[c].line = l then
        flip(kept[c].data);
      end;
      for g : gen_t do
        if rsp_net[c][g].valid & !isundefined(rsp_net[c][g].line)
           & rsp_net[c][g].line = l then
          flip(rsp_net[c][g].data);
        end;
      end;
    end;
  end;
end;

procedure clear_ghost_tx(c : cache_t);
begin
  for l : line_t do
    g_read[c][l] := false;
    g_write[c][l] := false;
  end;
  g_stale[c] := false;
end;

-- ----------------------------------------------------------------------------
-- L1 messages and abort
-- ----------------------------------------------------------------------------

procedure send_tok(c : cache_t; op : tok_op_t);
begin
  assert !tokq_net[c].valid "token request slot busy";
  tokq_net[c].valid := true;
  tokq_net[c].op := op;
end;

procedure release_token(c : cache_t);
begin
  if RELEASE_IN_FLIGHT then
    cache[c].tok := TOK_REL;
    send_tok(c, TOKEN_REL);
  else
    assert tok_held & tok_owner = c "TOKEN_REL from a cache without the token";
    tok_held := false;
    undefine tok_owner;
    cache[c].tok := TOK_NONE;
  end;
end;

procedure send_wb(c : cache_t; kind : wb_kind_t; l : line_t; v : value_t);
begin
  assert !cache[c].wb.valid "writeback entry busy";
  assert !wb_net[c].valid "writeback slot busy";
  check_committed(l, v);
  cache[c].wb.valid := true;
  cache[c].wb.stale := false;
  cache[c].wb.kind := kind;
  cache[c].wb.line := l;
  cache[c].wb.data := v;
  wb_net[c].valid := true;
  wb_net[c].kind := kind;
  wb_net[c].line := l;
  wb_net[c].data := v;
end;

-- A request keeps the generation its id last used
procedure send_req(c : cache_t; resend : boolean);
var g : gen_t;
begin
  g := cache[c].mshr.gen;
  assert !req_net[c][g].valid "request slot busy";
  req_net[c][g].valid := true;
  req_net[c][g].first := !req_net[c][1-g].valid;
  req_net[c][g].op := cache[c].mshr.op;
  req_net[c][g].line := cache[c].mshr.line;
  req_net[c][g].resend := resend;
end;

procedure alloc_mshr(c : cache_t; l : line_t; op : req_op_t);
begin
  cache[c].mshr.state := MSHR_WAIT;
  cache[c].mshr.line := l;
  cache[c].mshr.op := op;
  cache[c].mshr.resent := false;
  send_req(c, false);
end;

procedure resend_req(c : cache_t);
begin
  timeouts_left := timeouts_left - 1;
  cache[c].mshr.resent := true;
  cache[c].mshr.gen := 1 - cache[c].mshr.gen;
  send_req(c, true);
end;

-- Abort by a conflict: W lines invalidated, R, W and signature cleared
procedure l1_abort(c : cache_t);
begin
  assert !(cache[c].escalated & cache[c].window = WIN_OPEN)
    "escalated transaction aborted by a conflict inside its window";
  for l : line_t do
    if cache[c].line[l].w then
      clear_line(cache[c].line[l]);
    else
      cache[c].line[l].r := false;
      cache[c].line[l].sig := false;
    end;
  end;
  -- Without a miss outstanding the thread is idle again in the same step
  if cache[c].mshr.state = MSHR_IDLE then
    cache[c].tx := TX_IDLE;
  else
    cache[c].tx := TX_DOOMED;
  end;
  if cache[c].escalated then
    release_token(c);
  end;
  cache[c].escalated := false;
  cache[c].window := WIN_CLOSED;
  clear_ghost_tx(c);
end;

-- Snoop: conflict decision, RETRY or abort, then action on the line
procedure l1_snoop(c : cache_t; l : line_t; op : snp_op_t; var resp : srsp_op_t; var v : value_t);
var conflict : boolean;
begin
  undefine v;
  conflict := cache[c].tx = TX_ACTIVE
            & (cache[c].line[l].w
               | (op = SNP_INV & (cache[c].line[l].r | cache[c].line[l].sig)));

  if conflict & cache[c].escalated & cache[c].window != WIN_SHUT then
    cache[c].window := WIN_OPEN;
    assert cache[c].tok = TOK_HELD & tok_held & tok_owner = c "RETRY without the token";
    resp := SRSP_RETRY;
  else
    if conflict then
      l1_abort(c);
    end;

    -- Newest copy: L1 line outside the write set, else writeback entry
    resp := ACK;
    if line_valid(c, l) then
      assert !cache[c].line[l].w "snoop action on a write-set line";
      if cache[c].line[l].state = L1_M
         | (op = SNP_SHARED & cache[c].line[l].state = L1_E) then
        resp := ACK_DATA;
        v := cache[c].line[l].data;
      end;
      if op = SNP_SHARED then
        cache[c].line[l].state := L1_S;
      else
        clear_line(cache[c].line[l]);
      end;
    elsif wb_holds(c, l) & !cache[c].wb.stale then
      resp := ACK_DATA;
      v := cache[c].wb.data;
    end;
    if resp = ACK_DATA then
      check_committed(l, v);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Home node
-- ----------------------------------------------------------------------------

-- The answer is kept for a resend until the id carries a new request
procedure home_answer(r : cache_t; g : gen_t; l : line_t; op : rsp_op_t; v : value_t);
begin
  assert !rsp_net[r][g].valid "response slot busy";
  rsp_net[r][g].valid := true;
  rsp_net[r][g].op := op;
  kept[r].valid := true;
  kept[r].op := op;
  if op = DATA_S | op = DATA_E then
    rsp_net[r][g].line := l;
    rsp_net[r][g].data := v;
    kept[r].line := l;
    kept[r].data := v;
  else
    undefine kept[r].line;
    undefine kept[r].data;
  end;
end;

procedure home_snoop_answer(c : cache_t; l : line_t; snoop : snp_op_t;
                            op : srsp_op_t; v : value_t);
begin
  if op = ACK_DATA then
    home[l].mem := v;
  end;
  if op = SRSP_RETRY then
    -- nothing changes for the agent that answered RETRY
  elsif snoop = SNP_SHARED then
    home[l].owned := false;
    undefine home[l].owner;
    home[l].sharer[c] := true;
  else
    home[l].sharer[c] := false;
    if home[l].owned & home[l].owner = c then
      home[l].owned := false;
      undefine home[l].owner;
    end;
  end;
end;

-- Snoops are delivered and answered in the step that takes the request.
-- After RETRY, agents that answered SNP_INV stay removed.
procedure home_take(l : line_t; r : cache_t; op : req_op_t; g : gen_t);
var kind : req_op_t;
    retried : boolean;
    invalidated : boolean;
    resp : srsp_op_t;
    v : value_t;
begin
  clear_kept(kept[r]);
  kind := op;
  retried := false;
  invalidated := false;

  -- UPGRADE from an agent that is no longer a sharer is served with data
  if op = UPGRADE & !home[l].sharer[r] then
    kind := RD_UNIQUE;
  end;

  if kind = RD_SHARED then
    if home[l].owned & home[l].owner != r then
      l1_snoop(home[l].owner, l, SNP_SHARED, resp, v);
      home_snoop_answer(home[l].owner, l, SNP_SHARED, resp, v);
      retried := resp = SRSP_RETRY;
    end;
  else
    for c : cache_t do
      if c != r & (home[l].sharer[c] | (home[l].owned & home[l].owner = c)) then
        l1_snoop(c, l, SNP_INV, resp, v);
        home_snoop_answer(c, l, SNP_INV, resp, v);
        if resp = SRSP_RETRY then
          retried := true;
        else
          invalidated := true;
        end;
      end;
    end;
  end;

  if retried then
    cover "RETRY and an invalidated third copy in one request"
      CACHE_COUNT < 3 | invalidated;
    home_answer(r, g, l, RSP_RETRY, 0);
  else
    home[l].busy := true;
    home[l].req := r;
    if kind = RD_SHARED then
      if home[l].owned & home[l].owner = r then
        home_answer(r, g, l, DATA_E, home[l].mem);
      elsif exists c : cache_t do c != r & home[l].sharer[c] end then
        home[l].sharer[r] := true;
        home_answer(r, g, l, DATA_S, home[l].mem);
      else
        home[l].owned := true;
        home[l].owner := r;
        home[l].sharer[r] := false;
        home_answer(r, g, l, DATA_E, home[l].mem);
      end;
    else
      for c : cache_t do
        home[l].sharer[c] := false;
      end;
      home[l].owned := true;
      home[l].owner := r;
      if kind = UPGRADE then
        home_answer(r, g, l, GRANT_E, 0);
      else
        home_answer(r, g, l, DATA_E, home[l].mem);
      end;
    end;
  end;
end;

-- A resent request takes the first answer of either generation
procedure l1_answer(c : cache_t; g : gen_t);
var m : rsp_msg_t;
begin
  m := rsp_net[c][g];
  clear_rsp(rsp_net[c][g]);
  if cache[c].mshr.state = MSHR_WAIT & (g = cache[c].mshr.gen | cache[c].mshr.resent) then
    -- Model only: a kept answer that no resend can use is forgotten
    if !(exists h : gen_t do req_net[c][h].valid end) then
      clear_kept(kept[c]);
    end;
    if m.op = RSP_RETRY then
      cache[c].mshr.state := MSHR_BACKOFF;
    else
      switch m.op
      case GRANT_E:
        assert cache[c].mshr.op = UPGRADE "dataless grant to a read";
        assert cache[c].line[cache[c].mshr.line].state = L1_S
          "dataless grant to an UPGRADE of a line not held";
      case DATA_S:
        assert cache[c].mshr.op = RD_SHARED "GRANT_S to a write";
        assert !line_valid(c, cache[c].mshr.line) "grant to a line already valid";
      else
        assert !line_valid(c, cache[c].mshr.line)
             | (cache[c].mshr.op = UPGRADE & cache[c].line[cache[c].mshr.line].state = L1_S)
               "grant to a line already valid";
      end;
      cache[c].mshr.state := MSHR_GOT;
      cache[c].mshr.rsp := m.op;
      if m.op != GRANT_E then
        cache[c].mshr.data := m.data;
      end;
    end;
  end;
end;

-- COMP_ACK reaches the home node in the same step
procedure l1_install(c : cache_t);
var l : line_t;
begin
  l := cache[c].mshr.line;
  switch cache[c].mshr.rsp
  case DATA_S:
    cache[c].line[l].state := L1_S;
    cache[c].line[l].data := cache[c].mshr.data;
  case DATA_E:
    cache[c].line[l].state := L1_E;
    cache[c].line[l].data := cache[c].mshr.data;
  case GRANT_E:
    cache[c].line[l].state := L1_E;
  else
    error "install of an unexpected answer";
  end;
  check_committed(l, cache[c].line[l].data);
  clear_mshr(cache[c].mshr);
  if cache[c].tx = TX_DOOMED then
    cache[c].tx := TX_IDLE;
  end;
  assert home[l].busy & home[l].req = c "completion acknowledgement without a grant";
  home[l].busy := false;
  undefine home[l].req;
end;

-- Requests of one id arrive in the order they were sent
procedure home_request(c : cache_t; g : gen_t);
var m : req_msg_t;
begin
  m := req_net[c][g];
  clear_req(req_net[c][g]);
  if req_net[c][1-g].valid then
    req_net[c][1-g].first := true;
  end;
  if !m.resend then
    home_take(m.line, c, m.op, g);
    if !ANSWERS_IN_FLIGHT then
      l1_answer(c, g);
      if cache[c].mshr.state = MSHR_GOT then
        l1_install(c);
      end;
    end;
  else
    -- The original was answered when it was taken, so the kept answer is
    -- repeated without acting again
    assert kept[c].valid "resend without an answered original";
    assert !rsp_net[c][g].valid "response slot busy";
    rsp_net[c][g].valid := true;
    rsp_net[c][g].op := kept[c].op;
    if kept[c].op = DATA_S | kept[c].op = DATA_E then
      rsp_net[c][g].line := kept[c].line;
      rsp_net[c][g].data := kept[c].data;
    end;
    clear_kept(kept[c]);
  end;
end;

-- RSP_COMP reaches the L1 in the same step
procedure home_token(c : cache_t);
begin
  if tokq_net[c].op = TOKEN_ACQ then
    assert cache[c].tok = TOK_ACQ & cache[c].tx = TX_TOKEN_WAIT "token grant to an idle thread";
    tok_held := true;
    tok_owner := c;
    cache[c].tok := TOK_HELD;
    cache[c].tx := TX_ACTIVE;
    cache[c].escalated := true;
    cache[c].window := WIN_CLOSED;
    clear_ghost_tx(c);
  else
    assert cache[c].tok = TOK_REL "token COMP without a request";
    if tok_held & tok_owner = c then
      tok_held := false;
      undefine tok_owner;
    end;
    cache[c].tok := TOK_NONE;
  end;
  clear_tok_msg(tokq_net[c]);
end;

-- A read meets nothing on its way, because its cache holds no copy of the
-- line and waits on the miss, so it is taken in the step that sends it. An
-- UPGRADE stays in flight, where its line can be invalidated.
procedure take_at_once(c : cache_t);
begin
  if !ANSWERS_IN_FLIGHT & cache[c].mshr.op != UPGRADE then
    home_request(c, cache[c].mshr.gen);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  for c : cache_t do
    for l : line_t do
      clear_line(cache[c].line[l]);
    end;
    clear_mshr(cache[c].mshr);
    cache[c].mshr.gen := 0;
    clear_wb(cache[c].wb);
    cache[c].tx := TX_IDLE;
    cache[c].escalated := false;
    cache[c].window := WIN_CLOSED;
    cache[c].tok := TOK_NONE;
    clear_kept(kept[c]);
    for g : gen_t do
      clear_req(req_net[c][g]);
      clear_rsp(rsp_net[c][g]);
    end;
    clear_wb_msg(wb_net[c]);
    clear_tok_msg(tokq_net[c]);
    clear_ghost_tx(c);
  end;

  for l : line_t do
    home[l].mem := 0;
    home[l].owned := false;
    undefine home[l].owner;
    for c : cache_t do
      home[l].sharer[c] := false;
    end;
    home[l].busy := false;
    undefine home[l].req;
    g_mem[l] := 0;
  end;

  tok_held := false;
  undefine tok_owner;
  timeouts_left := TIMEOUT_BUDGET;
  losses_left := LOSS_BUDGET;
end;

-- ----------------------------------------------------------------------------
-- Core side
-- ----------------------------------------------------------------------------

-- A constrained transaction without the token makes one access and commits
-- in the step that performs it. Only the escalated transaction keeps read and
-- write sets across steps.
ruleset c : cache_t do

  -- Aborts of a transaction without the token change nothing outside its
  -- cache, so the count of four is left out and an idle cache can escalate
  -- at any time
  rule "txbegin escalated"
    cache[c].tx = TX_IDLE & cache[c].tok = TOK_NONE & cache[c].mshr.state = MSHR_IDLE
    & may_start(c)
  ==>
  begin
    cache[c].tx := TX_TOKEN_WAIT;
    cache[c].tok := TOK_ACQ;
    send_tok(c, TOKEN_ACQ);

    -- A free token is granted in the step that asks for it
    if !tok_held then
      home_token(c);
    end;
  end;

  -- The core waits on a miss, so TXEND follows the last fill
  rule "txend escalated"
    cache[c].tx = TX_ACTIVE & cache[c].escalated & cache[c].mshr.state = MSHR_IDLE
  ==>
  begin
    assert !g_stale[c] "commit after another commit overwrote the read or write set";
    for l : line_t do
      if cache[c].line[l].w then
        -- The superseded entry only writes dead memory from now on
        if wb_holds(c, l) then
          cache[c].wb.stale := true;
          undefine cache[c].wb.data;
          undefine wb_net[c].data;
        end;
        g_mem[l] := cache[c].line[l].data;
        undefine home[l].mem;
        normalize_line(l);
      end;
      cache[c].line[l].r := false;
      cache[c].line[l].w := false;
      cache[c].line[l].sig := false;
    end;
    clear_ghost_tx(c);
    cache[c].tx := TX_IDLE;
    cover "escalated commit after RETRY inside the window" cache[c].window = WIN_OPEN;
    release_token(c);
    cache[c].escalated := false;
    cache[c].window := WIN_CLOSED;
  end;

  ruleset l : line_t do

    -- Transaction without the token: access and commit
    rule "load and commit"
      plain_step(c) & cache[c].mshr.state = MSHR_IDLE & line_valid(c, l)
    ==>
    begin
      check_committed(l, cache[c].line[l].data);
      end;

    rule "store and commit"
      plain_step(c) & cache[c].mshr.state = MSHR_IDLE
      & (cache[c].line[l].state = L1_E | cache[c].line[l].state = L1_M)
    ==>
    begin
      -- Memory is dead while a dirty copy exists, and is left undefined
      -- so that no stale value splits states. A read of it is an error.
      cache[c].line[l].state := L1_M;
      undefine home[l].mem;
      if OTHER_DATA then
        cache[c].line[l].data := 1 - cache[c].line[l].data;
        g_mem[l] := cache[c].line[l].data;
        normalize_line(l);
      end;
      for d : cache_t do
        if d != c & (g_read[d][l] | g_write[d][l]) then
          g_stale[d] := true;
        end;
      end;
      end;

    -- A miss to a line with a writeback in flight waits for its COMP
    rule "load miss"
      (plain_step(c) | (cache[c].tx = TX_ACTIVE & cache[c].escalated))
      & cache[c].mshr.state = MSHR_IDLE
      & id_quiet(c) & !line_valid(c, l) & !wb_holds(c, l) & may_fill(c, l)
    ==>
    begin
      alloc_mshr(c, l, RD_SHARED);
      take_at_once(c);
    end;

    rule "store miss"
      (plain_step(c) | (cache[c].tx = TX_ACTIVE & cache[c].escalated))
      & cache[c].mshr.state = MSHR_IDLE
      & id_quiet(c) & !wb_holds(c, l) & may_fill(c, l)
      & (cache[c].line[l].state = L1_I | cache[c].line[l].state = L1_S)
    ==>
    begin
      if cache[c].line[l].state = L1_S then
        alloc_mshr(c, l, UPGRADE);
      else
        alloc_mshr(c, l, RD_UNIQUE);
      end;
      take_at_once(c);
    end;

    -- Escalated transaction
    rule "tracked load hit"
      cache[c].tx = TX_ACTIVE & cache[c].escalated & cache[c].mshr.state = MSHR_IDLE
      & line_valid(c, l) & !cache[c].line[l].r & !cache[c].line[l].w
    ==>
    begin
      check_committed(l, cache[c].line[l].data);
      cache[c].line[l].r := true;
      g_read[c][l] := true;
    end;

    -- A dirty line is copied out before its first speculative store
    rule "tracked store hit"
      cache[c].tx = TX_ACTIVE & cache[c].escalated & cache[c].mshr.state = MSHR_IDLE
      & (cache[c].line[l].state = L1_E | cache[c].line[l].state = L1_M)
      & !cache[c].line[l].w
      & (cache[c].line[l].state = L1_E | (HOLDER_WB & !cache[c].wb.valid))
    ==>
    begin
      if cache[c].line[l].state = L1_M then
        send_wb(c, WB_KEEP_EXCL, l, cache[c].line[l].data);
      end;
      cache[c].line[l].state := L1_M;
      cache[c].line[l].data := 1 - cache[c].line[l].data;
      cache[c].line[l].w := true;
      g_write[c][l] := true;
    end;

    -- Read lines leave for the signature, dirty ones through the writeback
    -- buffer
    rule "evict read line"
      cache[c].escalated & cache[c].line[l].r & !cache[c].line[l].w
      & !(RULE_UPGRADE_LINE_KEPT & mshr_on(c, l))
      & (cache[c].line[l].state != L1_M
         | (HOLDER_WB & !cache[c].wb.valid & !mshr_on(c, l)))
    ==>
    begin
      if cache[c].line[l].state = L1_M then
        send_wb(c, WB_KEEP_SHARED, l, cache[c].line[l].data);
      end;
      cache[c].line[l].sig := true;
      cache[c].line[l].state := L1_I;
      undefine cache[c].line[l].data;
      cache[c].line[l].r := false;
    end;

    -- A cache without the token drops a clean line to make room
    rule "drop clean line"
      DROPS & !cache[c].escalated
      & (cache[c].line[l].state = L1_S | cache[c].line[l].state = L1_E)
      & !mshr_on(c, l)
    ==>
    begin
      clear_line(cache[c].line[l]);
    end;

  end;
end;

-- ----------------------------------------------------------------------------
-- L1 fabric side
-- ----------------------------------------------------------------------------

ruleset c : cache_t; g : gen_t do
  rule "l1 response"
    rsp_net[c][g].valid
  ==>
  begin
    l1_answer(c, g);
  end;
end;

ruleset c : cache_t do
  rule "l1 install"
    cache[c].mshr.state = MSHR_GOT
  ==>
  begin
    l1_install(c);
  end;

  -- After RETRY the same request goes again as a new one, once the id is free
  rule "l1 request after backoff"
    cache[c].mshr.state = MSHR_BACKOFF & id_quiet(c)
  ==>
  begin
    cache[c].mshr.state := MSHR_WAIT;
    cache[c].mshr.resent := false;
    send_req(c, false);
    take_at_once(c);
  end;

  rule "l1 request timeout"
    cache[c].mshr.state = MSHR_WAIT & !cache[c].mshr.resent & timeouts_left > 0
  ==>
  begin
    resend_req(c);
  end;

  -- The RETRY window closes at its bound, at any time after it opened
  rule "retry window closes"
    cache[c].window = WIN_OPEN & cache[c].escalated
  ==>
  begin
    cache[c].window := WIN_SHUT;
  end;
end;

-- ----------------------------------------------------------------------------
-- Home node rules
-- ----------------------------------------------------------------------------

ruleset c : cache_t; g : gen_t do

  rule "home request"
    req_net[c][g].valid & req_net[c][g].first
    & (req_net[c][g].resend | !home[req_net[c][g].line].busy)
  ==>
  begin
    home_request(c, g);
  end;
end;

ruleset c : cache_t do

  -- Taken at once, also to a busy line, and kept only from the owner.
  -- RSP_COMP frees the entry in the same step.
  rule "home writeback"
    wb_net[c].valid
  ==>
  var m : wb_msg_t;
      l : line_t;
  begin
    m := wb_net[c];
    l := m.line;
    clear_wb_msg(wb_net[c]);
    if home[l].owned & home[l].owner = c then
      if isundefined(m.data) then
        undefine home[l].mem;
      else
        home[l].mem := m.data;
      end;
      if m.kind = WB_KEEP_SHARED then
        home[l].owned := false;
        undefine home[l].owner;
        home[l].sharer[c] := true;
      end;
    end;
    assert cache[c].wb.valid "writeback COMP without a writeback";
    clear_wb(cache[c].wb);
  end;

  rule "home token request"
    tokq_net[c].valid & (tokq_net[c].op = TOKEN_REL | !tok_held)
  ==>
  begin
    home_token(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Faults: one timeout, spent by a slow answer or by a lost RETRY
-- ----------------------------------------------------------------------------

-- The request whose answer is lost times out in the same step, so no other
-- request can spend the one timeout and leave it waiting forever
ruleset c : cache_t; g : gen_t do
  rule "lose retry answer"
    losses_left > 0 & timeouts_left > 0 & rsp_net[c][g].valid
    & rsp_net[c][g].op = RSP_RETRY
    & cache[c].mshr.state = MSHR_WAIT & !cache[c].mshr.resent
  ==>
  begin
    losses_left := losses_left - 1;
    clear_rsp(rsp_net[c][g]);
    resend_req(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "single writer or many readers"
  forall l : line_t do forall c : cache_t do forall d : cache_t do
    c != d & (cache[c].line[l].state = L1_E | cache[c].line[l].state = L1_M)
    -> cache[d].line[l].state = L1_I
  end end end;

invariant "exclusive copy recorded as owner"
  forall l : line_t do forall c : cache_t do
    (cache[c].line[l].state = L1_E | cache[c].line[l].state = L1_M)
    -> (home[l].owned & home[l].owner = c)
  end end;

invariant "shared copy recorded as sharer"
  forall l : line_t do forall c : cache_t do
    cache[c].line[l].state = L1_S
    -> (home[l].sharer[c] | (home[l].owned & home[l].owner = c & mshr_on(c, l)))
  end end;

invariant "valid committed copy holds the last committed value"
  forall l : line_t do forall c : cache_t do
    (line_valid(c, l) & !cache[c].line[l].w) -> cache[c].line[l].data = g_mem[l]
  end end;

-- Memory is current once no dirty copy or writeback of the line is left
invariant "memory holds the last committed value"
  forall l : line_t do
    (forall c : cache_t do cache[c].line[l].state != L1_M & !wb_holds(c, l) end)
    -> home[l].mem = g_mem[l]
  end;

invariant "write set only in an active transaction"
  forall c : cache_t do forall l : line_t do
    (cache[c].line[l].w | cache[c].line[l].r | cache[c].line[l].sig)
    -> cache[c].tx = TX_ACTIVE
  end end;

invariant "token exclusive"
  forall c : cache_t do forall d : cache_t do
    (cache[c].tok = TOK_HELD & cache[d].tok = TOK_HELD) -> c = d
  end end;

invariant "token holder known to the home node"
  forall c : cache_t do
    cache[c].tok = TOK_HELD -> (tok_held & tok_owner = c)
  end;

invariant "escalated transaction holds the token"
  forall c : cache_t do
    cache[c].escalated -> (cache[c].tx = TX_ACTIVE & cache[c].tok = TOK_HELD)
  end;

invariant "RETRY window open only for the token holder"
  forall c : cache_t do
    cache[c].window != WIN_CLOSED -> cache[c].escalated
  end;

liveness "every transaction and request completes"
  forall c : cache_t do
    cache[c].tx = TX_IDLE & !cache[c].wb.valid & cache[c].mshr.state = MSHR_IDLE
    & cache[c].tok = TOK_NONE
  end
  & forall l : line_t do !home[l].busy end;

-- ----------------------------------------------------------------------------
-- Cover points
-- ----------------------------------------------------------------------------

cover "two requesters backing off after RETRY"
  CACHE_COUNT < 3
  | exists c : cache_t do exists d : cache_t do
    c != d & cache[c].mshr.state = MSHR_BACKOFF & cache[d].mshr.state = MSHR_BACKOFF
  end end;

cover "requesters of both lines backing off"
  CACHE_COUNT < 3 | LINE_COUNT < 2
  | exists c : cache_t do exists d : cache_t do
    cache[c].mshr.state = MSHR_BACKOFF & cache[d].mshr.state = MSHR_BACKOFF
    & cache[c].mshr.line != cache[d].mshr.line
  end end;

cover "RETRY while the holder's clean copy is in flight"
  !HOLDER_WB
  | exists c : cache_t do exists d : cache_t do
    cache[c].escalated & cache[c].wb.valid & cache[c].wb.kind = WB_KEEP_EXCL
    & cache[d].mshr.state = MSHR_BACKOFF & cache[d].mshr.line = cache[c].wb.line
  end end;

cover "RETRY on a line held only in the holder's signature"
  exists c : cache_t do exists d : cache_t do exists l : line_t do
    cache[c].escalated & cache[c].line[l].sig & cache[c].window = WIN_OPEN
    & cache[d].mshr.state = MSHR_BACKOFF & cache[d].mshr.line = l
  end end end;

cover "lost RETRY answer repeated to the resend"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists g : gen_t do
      losses_left = 0 & cache[c].mshr.state = MSHR_WAIT & cache[c].mshr.resent
      & rsp_net[c][g].valid & rsp_net[c][g].op = RSP_RETRY
    end end;

cover "two RETRY answers in flight for one request"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do
      rsp_net[c][0].valid & rsp_net[c][0].op = RSP_RETRY
      & rsp_net[c][1].valid & rsp_net[c][1].op = RSP_RETRY
    end;

cover "backoff held until the second RETRY is dropped"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists g : gen_t do
      cache[c].mshr.state = MSHR_BACKOFF & rsp_net[c][g].valid & rsp_net[c][g].op = RSP_RETRY
    end end;
