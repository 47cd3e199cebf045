-- ============================================================================
-- stv_protocol.m  L1 to home node coherence and escalation protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and home node rules
-- ----------------------------------------------------------------------------

const
  CACHE_COUNT  : 3;
  LINE_COUNT   : 1;
  THREAD_COUNT : 2;
  RETRY_LIMIT  : 1;

  -- Home node keeps every SNP_SHARED responder as a sharer
  RULE_SHARER_KEPT : true;

  -- Home node answers a writeback to a busy line at once
  RULE_WB_BUSY     : true;

  -- Home node repeats an id's last answer to a marked resend
  RULE_REPEAT      : true;

  -- L1 sends nothing new on a resent id until its other answer is gone
  RULE_ID_HOLD     : true;

  -- L1 never evicts a shared line while its UPGRADE is outstanding
  RULE_UPGRADE_LINE_KEPT : true;

  -- Run: 0 escalation, 1 data, 2 escalation with data, 3 full writeback
  -- buffers with stores only, 4 timeout and lost answer, 5 reset
  SCENARIO : 1;

  ESCALATION     : SCENARIO = 0 | SCENARIO = 2;
  WRITEBACKS     : SCENARIO != 0 & SCENARIO != 4;
  DATA_TOGGLE    : SCENARIO != 0 & SCENARIO != 3;
  VICTIMS        : SCENARIO = 3;
  UPGRADES       : SCENARIO != 3;
  TRACKED_LOADS  : SCENARIO != 3;
  ACTIVE_LIMIT   : 2;
  SIBLING_BUDGET : SCENARIO = 4 ? 2 : 0;
  TIMEOUT_BUDGET : SCENARIO = 4 ? 1 : 0;
  LOSS_BUDGET    : SCENARIO = 4 ? 1 : 0;
  RESET_BUDGET   : SCENARIO = 5 ? 1 : 0;
  TOKENS_APART   : SCENARIO = 4;

type
  cache_t  : scalarset(CACHE_COUNT);
  line_t   : scalarset(LINE_COUNT);
  thread_t : 0..THREAD_COUNT-1;
  value_t  : 0..1;
  gen_t    : 0..1;
  retry_t  : 0..RETRY_LIMIT;

  l1_state_t  : enum { L1_I, L1_S, L1_E, L1_M };
  req_op_t    : enum { RD_SHARED, RD_UNIQUE, UPGRADE };
  rsp_op_t    : enum { DATA_S, DATA_E, GRANT_E, RSP_RETRY };
  snp_op_t    : enum { SNP_SHARED, SNP_INV };
  srsp_op_t   : enum { ACK, ACK_DATA, SRSP_RETRY };
  wb_kind_t   : enum { WB_FULL, WB_KEEP_EXCL, WB_KEEP_SHARED, WB_OTHER };
  tx_state_t  : enum { TX_IDLE, TX_TOKEN_WAIT, TX_ACTIVE, TX_DOOMED };
  tok_state_t : enum { TOK_NONE, TOK_ACQ, TOK_HELD, TOK_REL };
  tok_op_t    : enum { TOKEN_ACQ, TOKEN_REL };
  window_t    : enum { WIN_CLOSED, WIN_OPEN, WIN_EXPIRED };
  phase_t     : enum { PH_SNOOP, PH_ACK };

  -- L1 line with its thread 0 transaction bits
  line_rec_t : record
    state : l1_state_t;
    data  : value_t;
    r     : boolean;
    w     : boolean;
    sig   : boolean;
  end;

  mshr_t : record
    busy   : boolean;
    op     : req_op_t;
    gen    : gen_t;
    resent : boolean;
    victim : boolean;
    got    : boolean;
    rsp    : rsp_op_t;
    data   : value_t;
  end;

  wb_entry_t : record
    valid  : boolean;
    stale  : boolean;
    kind   : wb_kind_t;
    line   : line_t;
    data   : value_t;
    gen    : gen_t;
    resent : boolean;
  end;

  tok_thread_t : record
    state  : tok_state_t;
    gen    : gen_t;
    resent : boolean;
  end;

  cache_rec_t : record
    line        : array[line_t] of line_rec_t;
    mshr        : array[line_t] of mshr_t;
    wb          : wb_entry_t;
    tok         : array[thread_t] of tok_thread_t;
    tx          : tx_state_t;
    aborted     : boolean;
    window      : window_t;
    retries     : retry_t;
    in_reset    : boolean;
  end;

  -- Network slots, one per message that a resource can have in flight
  req_msg_t : record
    valid  : boolean;
    first  : boolean;
    op     : req_op_t;
    resend : boolean;
  end;

  rsp_msg_t : record
    valid : boolean;
    op    : rsp_op_t;
    data  : value_t;
  end;

  snp_msg_t : record
    valid : boolean;
    op    : snp_op_t;
  end;

  srsp_msg_t : record
    valid : boolean;
    op    : srsp_op_t;
    data  : value_t;
  end;

  wb_msg_t : record
    valid  : boolean;
    first  : boolean;
    kind   : wb_kind_t;
    line   : line_t;
    data   : value_t;
    resend : boolean;
  end;

  tok_msg_t : record
    valid  : boolean;
    first  : boolean;
    op     : tok_op_t;
    resend : boolean;
  end;

  last_answer_t : record
    valid : boolean;
    op    : rsp_op_t;
    data  : value_t;
  end;

  home_line_t : record
    mem     : value_t;
    owned   : boolean;
    owner   : cache_t;
    sharer  : array[cache_t] of boolean;
    busy    : boolean;
    phase   : phase_t;
    req     : cache_t;
    op      : req_op_t;
    gen     : gen_t;
    pend    : array[cache_t] of boolean;
    retried : boolean;
    cancel  : boolean;
    last    : array[cache_t] of last_answer_t;
  end;

var
  cache    : array[cache_t] of cache_rec_t;
  home     : array[line_t] of home_line_t;

  req_net  : array[cache_t] of array[line_t] of array[gen_t] of req_msg_t;
  rsp_net  : array[cache_t] of array[line_t] of array[gen_t] of rsp_msg_t;
  ack_net  : array[cache_t] of array[line_t] of boolean;
  snp_net  : array[cache_t] of array[line_t] of snp_msg_t;
  srsp_net : array[cache_t] of array[line_t] of srsp_msg_t;
  wb_net   : array[cache_t] of array[gen_t] of wb_msg_t;
  comp_net : array[cache_t] of array[gen_t] of boolean;
  tokq_net : array[cache_t] of array[thread_t] of array[gen_t] of tok_msg_t;
  toka_net : array[cache_t] of array[thread_t] of array[gen_t] of tok_msg_t;

  tok_held    : boolean;
  tok_owner   : cache_t;
  tok_last    : array[cache_t] of array[thread_t] of boolean;

  sibling_left  : 0..SIBLING_BUDGET;
  timeouts_left : 0..TIMEOUT_BUDGET;
  losses_left   : 0..LOSS_BUDGET;
  resets_left   : 0..RESET_BUDGET;

  -- Ghost state for the data checks
  g_mem   : array[line_t] of value_t;
  g_lost  : array[line_t] of boolean;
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

-- The core waits on a miss, so a cache has one request outstanding
function core_free(c : cache_t) : boolean;
begin
  return !cache[c].in_reset & forall l : line_t do !cache[c].mshr[l].busy end;
end;

-- A cache with a transaction, request, writeback or token in progress
function cache_busy(c : cache_t) : boolean;
begin
  return cache[c].tx != TX_IDLE | cache[c].wb.valid
       | (exists l : line_t do cache[c].mshr[l].busy end)
       | (exists t : thread_t do cache[c].tok[t].state != TOK_NONE end);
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

-- No token thread busy and no token message in flight
function tokens_idle() : boolean;
begin
  return forall c : cache_t do forall t : thread_t do
    cache[c].tok[t].state = TOK_NONE
    & !(exists g : gen_t do tokq_net[c][t][g].valid | toka_net[c][t][g].valid end)
  end end;
end;

-- No transaction, request, writeback or line message anywhere
function lines_idle() : boolean;
begin
  return forall c : cache_t do
    cache[c].tx = TX_IDLE & !cache[c].wb.valid
    & !(exists g : gen_t do wb_net[c][g].valid | comp_net[c][g] end)
    & forall l : line_t do
      !cache[c].mshr[l].busy & !ack_net[c][l] & !snp_net[c][l].valid
      & !srsp_net[c][l].valid
      & !(exists g : gen_t do req_net[c][l][g].valid | rsp_net[c][l][g].valid end)
    end
  end
  & forall l : line_t do !home[l].busy end;
end;

function wb_holds(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].wb.valid & cache[c].wb.kind != WB_OTHER & cache[c].wb.line = l;
end;

procedure check_committed(l : line_t; v : value_t);
begin
  if !g_lost[l] then
    assert v = g_mem[l] "data that is not the last committed value";
  end;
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
  m.busy := false;
  undefine m.op;
  m.resent := false;
  m.victim := false;
  m.got := false;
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
  e.resent := false;
end;

procedure clear_tok(var t : tok_thread_t);
begin
  t.state := TOK_NONE;
  t.resent := false;
end;

procedure clear_rsp(var m : rsp_msg_t);
begin
  m.valid := false;
  undefine m.op;
  undefine m.data;
end;

procedure clear_srsp(var m : srsp_msg_t);
begin
  m.valid := false;
  undefine m.op;
  undefine m.data;
end;

procedure clear_snp(var m : snp_msg_t);
begin
  m.valid := false;
  undefine m.op;
end;

procedure clear_req(var m : req_msg_t);
begin
  m.valid := false;
  m.first := false;
  undefine m.op;
  m.resend := false;
end;

procedure clear_wb_msg(var m : wb_msg_t);
begin
  m.valid := false;
  m.first := false;
  undefine m.kind;
  undefine m.line;
  undefine m.data;
  m.resend := false;
end;

procedure clear_tok_msg(var m : tok_msg_t);
begin
  m.valid := false;
  m.first := false;
  undefine m.op;
  m.resend := false;
end;

procedure clear_last(var a : last_answer_t);
begin
  a.valid := false;
  undefine a.op;
  undefine a.data;
end;

-- A resent id carries no new request until its other answer is gone
function mshr_id_free(c : cache_t; l : line_t) : boolean;
begin
  if RULE_ID_HOLD then
    return !(exists g : gen_t do req_net[c][l][g].valid | rsp_net[c][l][g].valid end);
  else
    -- Without the hold only the request slot of the model must be free
    return !(exists g : gen_t do req_net[c][l][g].valid end);
  end;
end;

function wb_id_free(c : cache_t) : boolean;
begin
  return !(exists g : gen_t do wb_net[c][g].valid | (RULE_ID_HOLD & comp_net[c][g]) end);
end;

function tok_id_free(c : cache_t; t : thread_t) : boolean;
begin
  return !(exists g : gen_t do
             tokq_net[c][t][g].valid | (RULE_ID_HOLD & toka_net[c][t][g].valid)
           end);
end;

procedure end_transaction(l : line_t);
begin
  home[l].busy := false;
  undefine home[l].phase;
  undefine home[l].req;
  undefine home[l].op;
  undefine home[l].gen;
  for c : cache_t do
    home[l].pend[c] := false;
  end;
  home[l].retried := false;
  home[l].cancel := false;
end;

procedure clear_ghost_tx(c : cache_t);
begin
  for l : line_t do
    g_read[c][l] := false;
    g_write[c][l] := false;
  end;
  g_stale[c] := false;
end;

-- Abort of thread 0: W lines invalidated, R, W and signature cleared
procedure l1_abort(c : cache_t);
begin
  for l : line_t do
    if cache[c].line[l].w then
      clear_line(cache[c].line[l]);
    else
      cache[c].line[l].r := false;
      cache[c].line[l].sig := false;
    end;
  end;
  cache[c].tx := TX_DOOMED;
  clear_ghost_tx(c);
end;

procedure send_tok(c : cache_t; t : thread_t; op : tok_op_t; resend : boolean);
begin
  assert !tokq_net[c][t][cache[c].tok[t].gen].valid "token request slot busy";
  tokq_net[c][t][cache[c].tok[t].gen].valid := true;
  tokq_net[c][t][cache[c].tok[t].gen].first := !tokq_net[c][t][1-cache[c].tok[t].gen].valid;
  tokq_net[c][t][cache[c].tok[t].gen].op := op;
  tokq_net[c][t][cache[c].tok[t].gen].resend := resend;
end;

procedure release_token(c : cache_t; t : thread_t);
begin
  cache[c].tok[t].state := TOK_REL;
  cache[c].tok[t].resent := false;
  send_tok(c, t, TOKEN_REL, false);
end;

procedure send_wb(c : cache_t; resend : boolean);
begin
  assert !wb_net[c][cache[c].wb.gen].valid "writeback slot busy";
  wb_net[c][cache[c].wb.gen].valid := true;
  wb_net[c][cache[c].wb.gen].first := !wb_net[c][1-cache[c].wb.gen].valid;
  wb_net[c][cache[c].wb.gen].kind := cache[c].wb.kind;
  if cache[c].wb.kind != WB_OTHER then
    wb_net[c][cache[c].wb.gen].line := cache[c].wb.line;
    wb_net[c][cache[c].wb.gen].data := cache[c].wb.data;
  end;
  wb_net[c][cache[c].wb.gen].resend := resend;
end;

procedure alloc_wb(c : cache_t; kind : wb_kind_t; l : line_t; v : value_t);
begin
  assert !cache[c].wb.valid "writeback entry busy";
  cache[c].wb.valid := true;
  cache[c].wb.stale := false;
  cache[c].wb.kind := kind;
  if kind != WB_OTHER then
    cache[c].wb.line := l;
    cache[c].wb.data := v;
    check_committed(l, v);
  end;
  cache[c].wb.resent := false;
  send_wb(c, false);
end;

procedure send_req(c : cache_t; l : line_t; op : req_op_t; resend : boolean);
begin
  assert !req_net[c][l][cache[c].mshr[l].gen].valid "request slot busy";
  req_net[c][l][cache[c].mshr[l].gen].valid := true;
  req_net[c][l][cache[c].mshr[l].gen].first := !req_net[c][l][1-cache[c].mshr[l].gen].valid;
  req_net[c][l][cache[c].mshr[l].gen].op := op;
  req_net[c][l][cache[c].mshr[l].gen].resend := resend;
end;

procedure alloc_mshr(c : cache_t; l : line_t; op : req_op_t; victim : boolean);
begin
  clear_mshr(cache[c].mshr[l]);
  cache[c].mshr[l].busy := true;
  cache[c].mshr[l].op := op;
  cache[c].mshr[l].victim := victim;
  send_req(c, l, op, false);
end;

-- Resend after a timeout, generation bit flipped
procedure resend_req(c : cache_t; l : line_t);
begin
  timeouts_left := timeouts_left - 1;
  cache[c].mshr[l].resent := true;
  cache[c].mshr[l].gen := 1 - cache[c].mshr[l].gen;
  send_req(c, l, cache[c].mshr[l].op, true);
end;

procedure resend_wb(c : cache_t);
begin
  timeouts_left := timeouts_left - 1;
  cache[c].wb.resent := true;
  cache[c].wb.gen := 1 - cache[c].wb.gen;
  send_wb(c, true);
end;

procedure resend_tok(c : cache_t; t : thread_t);
begin
  timeouts_left := timeouts_left - 1;
  cache[c].tok[t].resent := true;
  cache[c].tok[t].gen := 1 - cache[c].tok[t].gen;
  send_tok(c, t, TOKEN_REL, true);
end;

-- Home answer to requester r
procedure home_answer(l : line_t; r : cache_t; op : rsp_op_t; v : value_t);
var g : gen_t;
begin
  g := home[l].gen;
  assert !rsp_net[r][l][g].valid "response slot busy";
  rsp_net[r][l][g].valid := true;
  rsp_net[r][l][g].op := op;
  if op = DATA_S | op = DATA_E then
    rsp_net[r][l][g].data := v;
  end;
  if RULE_REPEAT then
    home[l].last[r].valid := true;
    home[l].last[r].op := op;
    if op = DATA_S | op = DATA_E then
      home[l].last[r].data := v;
    else
      undefine home[l].last[r].data;
    end;
  end;
end;

-- Home accepts data into memory
procedure home_write(l : line_t; v : value_t);
begin
  home[l].mem := v;
end;

function other_sharer(l : line_t; r : cache_t) : boolean;
begin
  return exists c : cache_t do c != r & home[l].sharer[c] end;
end;

-- Home starts a transaction for request (r, op) on an idle line
procedure home_start(l : line_t; r : cache_t; op : req_op_t; g : gen_t);
var any : boolean;
begin
  home[l].busy := true;
  home[l].phase := PH_SNOOP;
  home[l].req := r;
  home[l].op := op;
  home[l].gen := g;
  home[l].retried := false;
  home[l].cancel := false;
  if RULE_REPEAT then
    clear_last(home[l].last[r]);
  end;

  -- UPGRADE from a cache that is no longer a sharer is served with data
  if op = UPGRADE & !home[l].sharer[r] then
    home[l].op := RD_UNIQUE;
  end;

  any := false;
  if home[l].op = RD_SHARED then
    if home[l].owned & home[l].owner != r then
      assert !snp_net[home[l].owner][l].valid "snoop slot busy";
      snp_net[home[l].owner][l].valid := true;
      snp_net[home[l].owner][l].op := SNP_SHARED;
      home[l].pend[home[l].owner] := true;
    end;
  else
    for c : cache_t do
      if c != r & (home[l].sharer[c] | (home[l].owned & home[l].owner = c)) then
        assert !snp_net[c][l].valid "snoop slot busy";
        snp_net[c][l].valid := true;
        snp_net[c][l].op := SNP_INV;
        home[l].pend[c] := true;
      end;
    end;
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
      clear_mshr(cache[c].mshr[l]);
      cache[c].mshr[l].gen := 0;
      for g : gen_t do
        clear_req(req_net[c][l][g]);
        clear_rsp(rsp_net[c][l][g]);
      end;
      ack_net[c][l] := false;
      clear_snp(snp_net[c][l]);
      clear_srsp(srsp_net[c][l]);
    end;
    clear_wb(cache[c].wb);
    cache[c].wb.gen := 0;
    for t : thread_t do
      clear_tok(cache[c].tok[t]);
      cache[c].tok[t].gen := 0;
      tok_last[c][t] := false;
      for g : gen_t do
        clear_tok_msg(tokq_net[c][t][g]);
        clear_tok_msg(toka_net[c][t][g]);
      end;
    end;
    for g : gen_t do
      clear_wb_msg(wb_net[c][g]);
      comp_net[c][g] := false;
    end;
    cache[c].tx := TX_IDLE;
    cache[c].aborted := false;
    cache[c].window := WIN_CLOSED;
    cache[c].retries := 0;
    cache[c].in_reset := false;
    clear_ghost_tx(c);
  end;

  for l : line_t do
    home[l].mem := 0;
    home[l].owned := false;
    undefine home[l].owner;
    for c : cache_t do
      home[l].sharer[c] := false;
      home[l].pend[c] := false;
      clear_last(home[l].last[c]);
    end;
    end_transaction(l);
    g_mem[l] := 0;
    g_lost[l] := false;
  end;

  tok_held := false;
  undefine tok_owner;
  sibling_left := SIBLING_BUDGET;
  timeouts_left := TIMEOUT_BUDGET;
  losses_left := LOSS_BUDGET;
  resets_left := RESET_BUDGET;
end;

-- ----------------------------------------------------------------------------
-- Core side of thread 0
-- ----------------------------------------------------------------------------

ruleset c : cache_t do

  rule "txbegin"
    !cache[c].in_reset & cache[c].tx = TX_IDLE & may_start(c)
    & (!TOKENS_APART | tokens_idle())
  ==>
  begin
    cache[c].tx := TX_ACTIVE;
    clear_ghost_tx(c);
  end;

  -- Escalated TXBEGIN after an abort waits for the token
  rule "txbegin escalated"
    ESCALATION & !cache[c].in_reset & cache[c].tx = TX_IDLE & cache[c].aborted & may_start(c)
    & cache[c].tok[0].state = TOK_NONE & tok_id_free(c, 0)
  ==>
  begin
    cache[c].tx := TX_TOKEN_WAIT;
    cache[c].tok[0].state := TOK_ACQ;
    cache[c].tok[0].resent := false;
    send_tok(c, 0, TOKEN_ACQ, false);
  end;

  rule "txend commit"
    !cache[c].in_reset & cache[c].tx = TX_ACTIVE
  ==>
  begin
    assert !g_stale[c] "commit after another commit overwrote the read or write set";
    for l : line_t do
      if cache[c].line[l].w then
        if wb_holds(c, l) then
          cache[c].wb.stale := true;
        end;
        g_mem[l] := cache[c].line[l].data;
        g_lost[l] := false;
        for d : cache_t do
          if d != c & (g_read[d][l] | g_write[d][l]) then
            g_stale[d] := true;
          end;
        end;
      end;
      cache[c].line[l].r := false;
      cache[c].line[l].w := false;
      cache[c].line[l].sig := false;
    end;
    clear_ghost_tx(c);
    cache[c].tx := TX_IDLE;
    cache[c].aborted := false;
    if cache[c].tok[0].state = TOK_HELD then
      release_token(c, 0);
    end;
    cache[c].window := WIN_CLOSED;
    cache[c].retries := 0;
  end;

  rule "txend after abort"
    !cache[c].in_reset & cache[c].tx = TX_DOOMED
  ==>
  begin
    cache[c].tx := TX_IDLE;
    cache[c].aborted := ESCALATION;
    if cache[c].tok[0].state = TOK_HELD then
      release_token(c, 0);
    end;
    cache[c].window := WIN_CLOSED;
    cache[c].retries := 0;
  end;

  ruleset l : line_t do

    rule "tracked load hit"
      TRACKED_LOADS & !cache[c].in_reset & cache[c].tx = TX_ACTIVE & line_valid(c, l)
      & !cache[c].line[l].r & !cache[c].line[l].w
    ==>
    begin
      check_committed(l, cache[c].line[l].data);
      cache[c].line[l].r := true;
      g_read[c][l] := true;
    end;

    ruleset victim : boolean do
      rule "tracked load miss"
        TRACKED_LOADS & core_free(c) & cache[c].tx = TX_ACTIVE & !line_valid(c, l)
        & !wb_holds(c, l) & (VICTIMS | !victim) & mshr_id_free(c, l)
      ==>
      begin
        alloc_mshr(c, l, RD_SHARED, victim);
      end;

      rule "tracked store miss"
        core_free(c) & cache[c].tx = TX_ACTIVE
        & (cache[c].line[l].state = L1_I | (UPGRADES & cache[c].line[l].state = L1_S))
        & !wb_holds(c, l) & (VICTIMS | !victim) & mshr_id_free(c, l)
      ==>
      begin
        if cache[c].line[l].state = L1_S then
          alloc_mshr(c, l, UPGRADE, false);
        else
          alloc_mshr(c, l, RD_UNIQUE, victim);
        end;
      end;

    end;

    rule "tracked store hit"
        !cache[c].in_reset & cache[c].tx = TX_ACTIVE
        & (cache[c].line[l].state = L1_E | cache[c].line[l].state = L1_M)
        & !cache[c].line[l].w
        & (cache[c].line[l].state = L1_E
           | (WRITEBACKS & UPGRADES & !cache[c].wb.valid & wb_id_free(c)))
      ==>
      begin
        -- Clean copy of a dirty line before its first speculative store
        if cache[c].line[l].state = L1_M & !cache[c].line[l].w then
          alloc_wb(c, WB_KEEP_EXCL, l, cache[c].line[l].data);
        end;
        cache[c].line[l].state := L1_M;
        if DATA_TOGGLE then
          cache[c].line[l].data := 1 - cache[c].line[l].data;
        end;
        cache[c].line[l].w := true;
        g_write[c][l] := true;
      end;

    -- Associativity eviction of a line that is not in a write set
    rule "evict clean"
      !cache[c].in_reset & !(RULE_UPGRADE_LINE_KEPT & cache[c].mshr[l].busy) & may_start(c)
      & (cache[c].line[l].r | cache[c].tx = TX_IDLE)
      & (cache[c].line[l].state = L1_S | cache[c].line[l].state = L1_E)
    ==>
    begin
      if cache[c].line[l].r then
        cache[c].line[l].sig := true;
      end;
      cache[c].line[l].state := L1_I;
      undefine cache[c].line[l].data;
      cache[c].line[l].r := false;
    end;

    rule "evict dirty"
      WRITEBACKS & !cache[c].in_reset & !cache[c].mshr[l].busy & !cache[c].wb.valid & may_start(c)
      & wb_id_free(c)
      & cache[c].line[l].state = L1_M & !cache[c].line[l].w
    ==>
    begin
      if cache[c].line[l].r then
        alloc_wb(c, WB_KEEP_SHARED, l, cache[c].line[l].data);
        cache[c].line[l].sig := true;
      else
        alloc_wb(c, WB_FULL, l, cache[c].line[l].data);
      end;
      cache[c].line[l].state := L1_I;
      undefine cache[c].line[l].data;
      cache[c].line[l].r := false;
    end;

  end;
end;

-- ----------------------------------------------------------------------------
-- L1 fabric side
-- ----------------------------------------------------------------------------

ruleset c : cache_t; l : line_t; g : gen_t do

  -- First answer of either generation is taken, any other is dropped
  rule "l1 response"
    !cache[c].in_reset & rsp_net[c][l][g].valid
  ==>
  var m : rsp_msg_t;
  begin
    m := rsp_net[c][l][g];
    clear_rsp(rsp_net[c][l][g]);
    if cache[c].mshr[l].busy & !cache[c].mshr[l].got
       & (g = cache[c].mshr[l].gen | cache[c].mshr[l].resent) then
      -- Model only: a kept answer is forgotten once no resend can use it
      if !cache[c].mshr[l].resent then
        clear_last(home[l].last[c]);
      end;
      if m.op = RSP_RETRY then
        clear_mshr(cache[c].mshr[l]);
      else
        if m.op = GRANT_E then
          assert cache[c].mshr[l].op = UPGRADE "dataless grant to a read";
          assert cache[c].line[l].state = L1_S | cache[c].line[l].state = L1_I
            "dataless grant to a line already exclusive";
        else
          assert cache[c].line[l].state = L1_I
               | (cache[c].line[l].state = L1_S & cache[c].mshr[l].op = UPGRADE)
                 "grant to a line already valid";
          assert m.op = DATA_E | cache[c].mshr[l].op = RD_SHARED "GRANT_S to a write";
        end;
        cache[c].mshr[l].got := true;
        cache[c].mshr[l].rsp := m.op;
        if m.op != GRANT_E then
          cache[c].mshr[l].data := m.data;
        end;
      end;
    end;
  end;
end;

ruleset c : cache_t; l : line_t do

  -- Install: the abstract victim of another set needs a writeback entry
  rule "l1 install"
    !cache[c].in_reset & cache[c].mshr[l].busy & cache[c].mshr[l].got
    & (!cache[c].mshr[l].victim | (!cache[c].wb.valid & wb_id_free(c)))
  ==>
  begin
    if cache[c].mshr[l].victim then
      alloc_wb(c, WB_OTHER, l, 0);
    end;
    switch cache[c].mshr[l].rsp
    case DATA_S:
      cache[c].line[l].state := L1_S;
      cache[c].line[l].data := cache[c].mshr[l].data;
    case DATA_E:
      cache[c].line[l].state := L1_E;
      cache[c].line[l].data := cache[c].mshr[l].data;
    case GRANT_E:
      -- A line evicted while its UPGRADE was outstanding stays invalid, and
      -- the store misses again
      if cache[c].line[l].state = L1_S then
        cache[c].line[l].state := L1_E;
      end;
    else
      error "install of an unexpected answer";
    end;
    if line_valid(c, l) then
      check_committed(l, cache[c].line[l].data);
    end;
    assert !ack_net[c][l] "ack slot busy";
    ack_net[c][l] := true;
    clear_mshr(cache[c].mshr[l]);
  end;

  rule "l1 request timeout"
    !cache[c].in_reset & cache[c].mshr[l].busy & !cache[c].mshr[l].got
    & !cache[c].mshr[l].resent & timeouts_left > 0 & resets_left = RESET_BUDGET
  ==>
  begin
    resend_req(c, l);
  end;

  -- Snoop: conflict decision, RETRY or abort, then action on the line
  rule "l1 snoop"
    !cache[c].in_reset & snp_net[c][l].valid
  ==>
  var op : snp_op_t;
      conflict : boolean;
      resp : srsp_op_t;
      v : value_t;
  begin
    op := snp_net[c][l].op;
    clear_snp(snp_net[c][l]);
    assert !srsp_net[c][l].valid "snoop response slot busy";
    undefine v;

    conflict := cache[c].tx = TX_ACTIVE
              & (cache[c].line[l].w
                 | (op = SNP_INV & (cache[c].line[l].r | cache[c].line[l].sig)));

    if conflict & cache[c].tok[0].state = TOK_HELD & cache[c].window != WIN_EXPIRED then
      if cache[c].window = WIN_CLOSED then
        cache[c].window := WIN_OPEN;
        cache[c].retries := RETRY_LIMIT;
      end;
      assert tok_held & tok_owner = c "RETRY without the token";
      cache[c].retries := cache[c].retries - 1;
      if cache[c].retries = 0 then
        cache[c].window := WIN_EXPIRED;
      end;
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
          -- signature bit survives: it belongs to the transaction
        end;
      elsif wb_holds(c, l) & !cache[c].wb.stale then
        resp := ACK_DATA;
        v := cache[c].wb.data;
      end;
    end;

    if resp = ACK_DATA then
      check_committed(l, v);
    end;
    srsp_net[c][l].valid := true;
    srsp_net[c][l].op := resp;
    if resp = ACK_DATA then
      srsp_net[c][l].data := v;
    end;
  end;

  rule "retry window closes"
    !cache[c].in_reset & cache[c].window = WIN_OPEN
  ==>
  begin
    cache[c].window := WIN_EXPIRED;
  end;

end;

-- Writeback COMP and timeout
ruleset c : cache_t; g : gen_t do
  rule "l1 writeback comp"
    !cache[c].in_reset & comp_net[c][g]
  ==>
  begin
    comp_net[c][g] := false;
    if cache[c].wb.valid & (g = cache[c].wb.gen | cache[c].wb.resent) then
      clear_wb(cache[c].wb);
    end;
  end;
end;

ruleset c : cache_t do
  rule "l1 writeback timeout"
    !cache[c].in_reset & cache[c].wb.valid & !cache[c].wb.resent & timeouts_left > 0 & resets_left = RESET_BUDGET
  ==>
  begin
    resend_wb(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Escalation token, per thread
-- ----------------------------------------------------------------------------

ruleset c : cache_t; t : thread_t do

  -- Token-only threads: escalated transactions whose line accesses are not
  -- modelled (thread 1, and thread 0 too in runs without escalation)
  rule "sibling token acquire"
    !cache[c].in_reset & (t = 1 | !ESCALATION) & cache[c].tok[t].state = TOK_NONE
    & sibling_left > 0 & tok_id_free(c, t)
    & may_start(c)
    & (!TOKENS_APART | lines_idle())
  ==>
  begin
    sibling_left := sibling_left - 1;
    cache[c].tok[t].state := TOK_ACQ;
    cache[c].tok[t].resent := false;
    send_tok(c, t, TOKEN_ACQ, false);
  end;

  rule "sibling token release"
    !cache[c].in_reset & (t = 1 | !ESCALATION) & cache[c].tok[t].state = TOK_HELD
  ==>
  begin
    release_token(c, t);
  end;

  rule "token release timeout"
    !cache[c].in_reset & cache[c].tok[t].state = TOK_REL & !cache[c].tok[t].resent
    & timeouts_left > 0 & resets_left = RESET_BUDGET
  ==>
  begin
    resend_tok(c, t);
  end;

  ruleset g : gen_t do
    rule "l1 token answer"
      !cache[c].in_reset & toka_net[c][t][g].valid
    ==>
    var op : tok_op_t;
    begin
      op := toka_net[c][t][g].op;
      clear_tok_msg(toka_net[c][t][g]);
      if op = TOKEN_ACQ then
        assert cache[c].tok[t].state = TOK_ACQ & g = cache[c].tok[t].gen
          "token grant without a request";
        cache[c].tok[t].state := TOK_HELD;
        if t = 0 & ESCALATION then
          assert cache[c].tx = TX_TOKEN_WAIT "token grant to an idle thread";
          cache[c].tx := TX_ACTIVE;
          clear_ghost_tx(c);
          cache[c].window := WIN_CLOSED;
          cache[c].retries := 0;
        end;
      elsif cache[c].tok[t].state = TOK_REL
            & (g = cache[c].tok[t].gen | cache[c].tok[t].resent) then
        if !cache[c].tok[t].resent then
          tok_last[c][t] := false;
        end;
        cache[c].tok[t].state := TOK_NONE;
        cache[c].tok[t].resent := false;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Home node
-- ----------------------------------------------------------------------------

ruleset c : cache_t; l : line_t; g : gen_t do

  -- Requests of one id arrive in the order they were sent
  rule "home request"
    !cache[c].in_reset & req_net[c][l][g].valid & req_net[c][l][g].first
    & ((req_net[c][l][g].resend & (RULE_REPEAT | (home[l].busy & home[l].req = c)))
       | !home[l].busy)
  ==>
  var m : req_msg_t;
  begin
    m := req_net[c][l][g];
    if req_net[c][l][1-g].valid then
      req_net[c][l][1-g].first := true;
    end;
    if !m.resend then
      clear_req(req_net[c][l][g]);
      home_start(l, c, m.op, g);
    elsif RULE_REPEAT then
      clear_req(req_net[c][l][g]);
      if home[l].busy & home[l].req = c & home[l].phase = PH_SNOOP then
        -- The original is still in progress and will answer, so the resend
        -- is dropped
      elsif home[l].last[c].valid then
        assert !rsp_net[c][l][g].valid "response slot busy";
        rsp_net[c][l][g].valid := true;
        rsp_net[c][l][g].op := home[l].last[c].op;
        if home[l].last[c].op = DATA_S | home[l].last[c].op = DATA_E then
          rsp_net[c][l][g].data := home[l].last[c].data;
        end;
        clear_last(home[l].last[c]);
      else
        error "resend without an answered original";
      end;
    else
      -- Without H7: drop a resend whose original is held, else act on it
      if home[l].busy & home[l].req = c then
        clear_req(req_net[c][l][g]);
      else
        clear_req(req_net[c][l][g]);
        home_start(l, c, m.op, g);
      end;
    end;
  end;
end;

ruleset l : line_t do
  rule "home snoops done"
    home[l].busy & home[l].phase = PH_SNOOP
    & !(exists c : cache_t do home[l].pend[c] end)
  ==>
  var r : cache_t;
  begin
    r := home[l].req;
    if home[l].cancel then
      end_transaction(l);
    elsif home[l].retried then
      home_answer(l, r, RSP_RETRY, 0);
      end_transaction(l);
    else
      home[l].phase := PH_ACK;
      if home[l].op = RD_SHARED then
        if home[l].owned & home[l].owner = r then
          home_answer(l, r, DATA_E, home[l].mem);
        elsif other_sharer(l, r) then
          home[l].sharer[r] := true;
          home_answer(l, r, DATA_S, home[l].mem);
        else
          home[l].owned := true;
          home[l].owner := r;
          home[l].sharer[r] := false;
          home_answer(l, r, DATA_E, home[l].mem);
        end;
      else
        for d : cache_t do
          home[l].sharer[d] := false;
        end;
        home[l].owned := true;
        home[l].owner := r;
        if home[l].op = UPGRADE then
          home_answer(l, r, GRANT_E, 0);
        else
          home_answer(l, r, DATA_E, home[l].mem);
        end;
      end;
    end;
  end;
end;

ruleset c : cache_t; l : line_t do

  rule "home completion ack"
    !cache[c].in_reset & ack_net[c][l]
  ==>
  begin
    ack_net[c][l] := false;
    assert home[l].busy & home[l].phase = PH_ACK & home[l].req = c
      "completion acknowledgement without a grant";
    end_transaction(l);
  end;

  rule "home snoop response"
    !cache[c].in_reset & srsp_net[c][l].valid
  ==>
  var m : srsp_msg_t;
  begin
    m := srsp_net[c][l];
    clear_srsp(srsp_net[c][l]);
    assert home[l].busy & home[l].phase = PH_SNOOP & home[l].pend[c]
      "snoop response without a snoop";
    home[l].pend[c] := false;
    if m.op = ACK_DATA then
      home_write(l, m.data);
    end;
    if m.op = SRSP_RETRY then
      home[l].retried := true;
    elsif home[l].op = RD_SHARED then
      home[l].owned := false;
      undefine home[l].owner;
      home[l].sharer[c] := RULE_SHARER_KEPT | m.op = ACK_DATA;
    else
      home[l].sharer[c] := false;
      if home[l].owned & home[l].owner = c then
        home[l].owned := false;
        undefine home[l].owner;
      end;
    end;
  end;
end;

ruleset c : cache_t; g : gen_t do
  rule "home writeback"
    !cache[c].in_reset & wb_net[c][g].valid & wb_net[c][g].first
    & (wb_net[c][g].kind = WB_OTHER | RULE_WB_BUSY | !home[wb_net[c][g].line].busy)
  ==>
  var m : wb_msg_t;
      l : line_t;
  begin
    m := wb_net[c][g];
    clear_wb_msg(wb_net[c][g]);
    if wb_net[c][1-g].valid then
      wb_net[c][1-g].first := true;
    end;
    if m.kind != WB_OTHER then
      l := m.line;
      if m.resend & RULE_REPEAT then
        -- answered again without acting
      elsif home[l].owned & home[l].owner = c then
        home_write(l, m.data);
        if m.kind = WB_FULL then
          home[l].owned := false;
          undefine home[l].owner;
        elsif m.kind = WB_KEEP_SHARED then
          home[l].owned := false;
          undefine home[l].owner;
          home[l].sharer[c] := true;
        end;
      elsif m.kind = WB_FULL then
        -- ownership moved on: data discarded
        home[l].sharer[c] := false;
      end;
    end;
    assert !comp_net[c][g] "writeback COMP slot busy";
    comp_net[c][g] := true;
  end;
end;

ruleset c : cache_t; t : thread_t; g : gen_t do
  rule "home token request"
    !cache[c].in_reset & tokq_net[c][t][g].valid & tokq_net[c][t][g].first
    & (tokq_net[c][t][g].op = TOKEN_REL | !tok_held)
  ==>
  var m : tok_msg_t;
  begin
    m := tokq_net[c][t][g];
    clear_tok_msg(tokq_net[c][t][g]);
    if tokq_net[c][t][1-g].valid then
      tokq_net[c][t][1-g].first := true;
    end;
    if m.op = TOKEN_ACQ then
      tok_held := true;
      tok_owner := c;
      tok_last[c][t] := false;
    elsif m.resend & RULE_REPEAT then
      assert tok_last[c][t] "resend without an answered original";
      tok_last[c][t] := false;
    else
      -- The holder is known by agent only
      if tok_held & tok_owner = c then
        tok_held := false;
        undefine tok_owner;
      end;
      tok_last[c][t] := true;
    end;
    assert !toka_net[c][t][g].valid "token answer slot busy";
    toka_net[c][t][g].valid := true;
    toka_net[c][t][g].op := m.op;
  end;
end;

-- ----------------------------------------------------------------------------
-- Faults: one lost answer, one L1 reset
-- ----------------------------------------------------------------------------

-- A lost answer spends the one timeout on its own request, which times out in
-- the same step. Otherwise another request could take the timeout and leave
-- the loser waiting forever, which no per-request timer allows.
ruleset c : cache_t; l : line_t; g : gen_t do
  rule "lose response"
    losses_left > 0 & timeouts_left > 0 & resets_left = RESET_BUDGET & rsp_net[c][l][g].valid
    & cache[c].mshr[l].busy & !cache[c].mshr[l].resent
  ==>
  begin
    losses_left := losses_left - 1;
    clear_rsp(rsp_net[c][l][g]);
    resend_req(c, l);
  end;
end;

ruleset c : cache_t; g : gen_t do
  rule "lose writeback comp"
    losses_left > 0 & timeouts_left > 0 & resets_left = RESET_BUDGET & comp_net[c][g]
    & cache[c].wb.valid & !cache[c].wb.resent
  ==>
  begin
    losses_left := losses_left - 1;
    comp_net[c][g] := false;
    resend_wb(c);
  end;
end;

ruleset c : cache_t; t : thread_t; g : gen_t do
  rule "lose token comp"
    losses_left > 0 & timeouts_left > 0 & resets_left = RESET_BUDGET & toka_net[c][t][g].valid
    & toka_net[c][t][g].op = TOKEN_REL & cache[c].tok[t].state = TOK_REL
    & !cache[c].tok[t].resent
  ==>
  begin
    losses_left := losses_left - 1;
    clear_tok_msg(toka_net[c][t][g]);
    resend_tok(c, t);
  end;
end;

ruleset c : cache_t do

  -- Reset of one L1: its dirty data is gone, so those lines stop being checked
  rule "l1 reset"
    resets_left > 0 & timeouts_left = TIMEOUT_BUDGET & !cache[c].in_reset
  ==>
  begin
    resets_left := resets_left - 1;
    for l : line_t do
      if cache[c].line[l].state = L1_M & !cache[c].line[l].w
         | (wb_holds(c, l) & !cache[c].wb.stale)
         | (srsp_net[c][l].valid & srsp_net[c][l].op = ACK_DATA) then
        g_lost[l] := true;
      end;
      clear_line(cache[c].line[l]);
      clear_mshr(cache[c].mshr[l]);
      cache[c].mshr[l].gen := 0;
    end;
    clear_wb(cache[c].wb);
    cache[c].wb.gen := 0;
    for t : thread_t do
      clear_tok(cache[c].tok[t]);
      cache[c].tok[t].gen := 0;
    end;
    cache[c].tx := TX_IDLE;
    cache[c].aborted := false;
    cache[c].window := WIN_CLOSED;
    cache[c].retries := 0;
    cache[c].in_reset := true;
    clear_ghost_tx(c);
  end;

  -- Home clean-up, then credits return and the reset ends
  rule "home reset clean-up"
    cache[c].in_reset
  ==>
  begin
    for l : line_t do
      for g : gen_t do
        clear_req(req_net[c][l][g]);
        clear_rsp(rsp_net[c][l][g]);
      end;
      ack_net[c][l] := false;
      clear_snp(snp_net[c][l]);
      clear_srsp(srsp_net[c][l]);
      clear_last(home[l].last[c]);
      if home[l].busy & home[l].req = c then
        if home[l].phase = PH_ACK then
          end_transaction(l);
        else
          home[l].cancel := true;
        end;
      end;
      if home[l].busy & home[l].pend[c] then
        home[l].pend[c] := false;
        if home[l].op = RD_SHARED then
          home[l].owned := false;
          undefine home[l].owner;
        end;
      end;
      home[l].sharer[c] := false;
      if home[l].owned & home[l].owner = c then
        home[l].owned := false;
        undefine home[l].owner;
      end;
    end;
    for g : gen_t do
      clear_wb_msg(wb_net[c][g]);
      comp_net[c][g] := false;
    end;
    for t : thread_t do
      tok_last[c][t] := false;
      for g : gen_t do
        clear_tok_msg(tokq_net[c][t][g]);
        clear_tok_msg(toka_net[c][t][g]);
      end;
    end;
    if tok_held & tok_owner = c then
      tok_held := false;
      undefine tok_owner;
    end;
    cache[c].in_reset := false;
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

invariant "valid committed copy holds the last committed value"
  forall l : line_t do forall c : cache_t do
    (line_valid(c, l) & !cache[c].line[l].w & !g_lost[l])
    -> cache[c].line[l].data = g_mem[l]
  end end;

invariant "write set only in an active transaction"
  forall c : cache_t do forall l : line_t do
    (cache[c].line[l].w | cache[c].line[l].r | cache[c].line[l].sig)
    -> cache[c].tx = TX_ACTIVE
  end end;

invariant "token exclusive"
  forall c : cache_t do forall t : thread_t do forall d : cache_t do forall u : thread_t do
    (cache[c].tok[t].state = TOK_HELD & cache[d].tok[u].state = TOK_HELD)
    -> (c = d & t = u)
  end end end end;

invariant "token holder known to the home node"
  forall c : cache_t do forall t : thread_t do
    cache[c].tok[t].state = TOK_HELD -> (tok_held & tok_owner = c)
  end end;

invariant "RETRY only inside the window"
  forall c : cache_t do
    cache[c].window = WIN_OPEN -> (cache[c].tok[0].state = TOK_HELD & cache[c].retries > 0)
  end;

liveness "every request completes"
  forall c : cache_t do
    cache[c].tx = TX_IDLE & !cache[c].wb.valid
    & (forall l : line_t do !cache[c].mshr[l].busy end)
    & (forall t : thread_t do cache[c].tok[t].state = TOK_NONE end)
  end
  & forall l : line_t do !home[l].busy end;

-- ----------------------------------------------------------------------------
-- Timeout cover points
-- ----------------------------------------------------------------------------

-- Each holds trivially in a run without timeouts. An unreached cover point is
-- reported as an error.
cover "repeated grant after a lost answer"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists l : line_t do
      cache[c].mshr[l].busy & cache[c].mshr[l].resent & losses_left = 0
      & rsp_net[c][l][cache[c].mshr[l].gen].valid
      & (rsp_net[c][l][cache[c].mshr[l].gen].op = DATA_S
         | rsp_net[c][l][cache[c].mshr[l].gen].op = DATA_E)
    end end;

cover "late original answer after the resend"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists l : line_t do
      cache[c].mshr[l].busy & cache[c].mshr[l].resent & !cache[c].mshr[l].got
      & rsp_net[c][l][1-cache[c].mshr[l].gen].valid
    end end;

cover "second answer in flight after the first was taken"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists l : line_t do exists g : gen_t do
      rsp_net[c][l][g].valid & (!cache[c].mshr[l].busy | cache[c].mshr[l].got)
    end end end;

cover "resent TOKEN_REL while the sibling holds the token"
  TIMEOUT_BUDGET = 0
  | exists c : cache_t do exists t : thread_t do exists g : gen_t do
      tokq_net[c][t][g].valid & tokq_net[c][t][g].resend
      & cache[c].tok[1-t].state = TOK_HELD
    end end end;

-- ----------------------------------------------------------------------------
-- Upgrade cover point
-- ----------------------------------------------------------------------------

cover "dataless grant to an UPGRADE whose line was evicted"
  RULE_UPGRADE_LINE_KEPT
  | exists c : cache_t do exists l : line_t do
      cache[c].mshr[l].busy & cache[c].mshr[l].got & cache[c].mshr[l].rsp = GRANT_E
      & cache[c].line[l].state = L1_I
    end end;
