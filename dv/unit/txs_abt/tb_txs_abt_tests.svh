// =============================================================================
// tb_txs_abt_tests.svh : Directed and random tests of tb_txs_abt
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

task automatic sweep();
  idle(Lines + 1);
endtask

task automatic begin_tx(int t, bit constrained = 0);
  run_op(t, OP_TXBEGIN, constrained);
endtask

// Close a thread's transaction with a drained store queue
task automatic commit_tx(int t);
  store_empty[t] = 1;
  while (threads[t].depth > 1) run_op(t, OP_TXEND);
  run_op(t, OP_TXEND);
endtask

task automatic expect_last(int t, abort_cause_e cause);
  expect_eq($sformatf("last cause[%0d]", t), threads[t].cause, cause);
endtask

// Valid bit of a word that fails parity
function automatic bit valid_vote(bit valid, bit dirty, bit excl);
  return (valid && dirty) || (valid && excl) || (dirty && excl);
endfunction

task automatic invalidate_line(int port, int index);
  set_bits(port, UPD_INVALIDATE, index, 2'b00, 2'b00);
  update[port].addr = lines[index].addr;
endtask

// ===========================================================================
// Flash operations
// ===========================================================================

task automatic test_flash();
  phase = "flash";
  fill_cache();
  begin_tx(0);
  begin_tx(1);
  set_bits(UpdateLd0, UPD_SET_READ, 0, 2'b01, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 0, 2'b01, 2'b00);
  set_bits(UpdateSt, UPD_SET_WRITE, 4, 2'b00, 2'b01);
  step();
  set_bits(UpdateLd0, UPD_SET_READ, 1, 2'b01, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 6, 2'b10, 2'b00);
  set_bits(UpdateSt, UPD_SET_WRITE, 5, 2'b00, 2'b01);
  step();
  set_bits(UpdateLd1, UPD_SET_READ, 1, 2'b10, 2'b00);
  set_bits(UpdateSt, UPD_SET_WRITE, 7, 2'b00, 2'b10);
  step();
  sweep();

  // Commit waits for the store drain
  store_empty[0] = 0;
  op(0, OP_TXEND);
  step();
  idle(6);
  expect_eq("commit before drain", threads[0].depth, 1);
  store_empty[0] = 1;
  idle(4);
  expect_eq("commit after drain", threads[0].depth, 0);

  // Abort invalidates the W lines of thread 1 only
  run_op(1, OP_TXABORT, 0, 8'hC3);
  expect_last(1, CAUSE_EXPLICIT);
  expect_eq("aborted W line", lines[7].valid, 0);
  expect_eq("committed W line", lines[4].valid, 1);
  expect_eq("committed W line dirty", lines[4].dirty, 1);
  sweep();
endtask

// ===========================================================================
// Nesting, suspend and doomed transactions
// ===========================================================================

task automatic test_nesting();
  phase = "nesting";
  for (int level = 0; level < MaxDepth; level++) begin
    begin_tx(0, level == 0);
  end
  expect_eq("depth at limit", threads[0].depth, MaxDepth);
  run_op(0, OP_TXBEGIN);
  expect_last(0, CAUSE_NEST_OVERFLOW);
  expect_eq("depth after overflow", threads[0].depth, MaxDepth);
  run_op(0, OP_TXBEGIN);
  run_op(0, OP_TXSTAT);
  close_thread(0);
  run_op(0, OP_TXEND);
  run_op(0, OP_TXABORT, 0, 8'h11);
  expect_last(0, CAUSE_NEST_OVERFLOW);
endtask

task automatic test_overflow_suspended();
  phase = "overflow while suspended";
  begin_tx(1);
  run_op(1, OP_TXSUSPEND);
  for (int level = 1; level < MaxDepth; level++) begin
    begin_tx(1);
  end
  run_op(1, OP_TXBEGIN);
  expect_last(1, CAUSE_NEST_OVERFLOW);
  expect_eq("still suspended", threads[1].suspended, 1);
  expect_eq("doomed", threads[1].doomed, 1);
  run_op(1, OP_TXSTAT);
  run_op(1, OP_TXRESUME);
  close_thread(1);
endtask

task automatic test_suspend();
  phase = "suspend";
  begin_tx(0);
  run_op(0, OP_TXSUSPEND);
  run_op(0, OP_TXSTAT);
  run_op(0, OP_TXRESUME);
  run_op(0, OP_TXSUSPEND);
  commit_tx(0);
  expect_eq("suspend cleared by commit", threads[0].suspended, 0);
  run_op(0, OP_TXSUSPEND);
  run_op(0, OP_TXRESUME);
endtask

task automatic test_doomed();
  phase = "doomed";
  begin_tx(0);
  begin_tx(0);
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT, 0, addr_for(3, 77), 1);
  step();
  step();
  expect_eq("doomed", threads[0].doomed, 1);
  run_op(0, OP_TXSTAT);
  request_abort(AbortSt, 0, CAUSE_CONFLICT_SELF);
  step();
  expect_last(0, CAUSE_CONFLICT_EXT);
  run_op(0, OP_TXBEGIN);
  run_op(0, OP_TXSUSPEND);
  run_op(0, OP_TXEND);
  run_op(0, OP_TXEND);
  run_op(0, OP_TXEND);
  expect_eq("closed", threads[0].depth, 0);
  run_op(0, OP_TXSTAT);

  // A doomed TXABORT records nothing new
  begin_tx(1);
  request_abort(AbortMshr, 1, CAUSE_FABRIC);
  step();
  run_op(1, OP_TXABORT, 0, 8'h99);
  expect_last(1, CAUSE_FABRIC);
endtask

// ===========================================================================
// Cause priority, stale requests and the commit race
// ===========================================================================

task automatic test_priority();
  abort_cause_e causes[8] = '{
      CAUSE_ECC,
      CAUSE_FABRIC,
      CAUSE_CONFLICT_EXT,
      CAUSE_CONFLICT_SIB,
      CAUSE_CONFLICT_SELF,
      CAUSE_CAPACITY,
      CAUSE_NEST_OVERFLOW,
      CAUSE_EXPLICIT
  };
  phase = "priority";
  for (int round = 0; round < 40; round++) begin
    int t = round % 2;
    begin_tx(t);
    for (int source = 0; source < Sources; source++) begin
      if ($urandom_range(0, 1) == 1) begin
        request_abort(source, t, causes[$urandom_range(0, 7)], 0, addr_for(
                      $urandom_range(0, Sets - 1), $urandom_range(0, 999)), $urandom_range(0, 1),
                      $urandom_range(0, 1));
      end
    end
    step();
    step();
    run_op(t, OP_TXSTAT);
    close_thread(t);
  end

  // A TXABORT and a conflict in one cycle record the conflict
  begin_tx(0);
  op(0, OP_TXABORT, 0, 8'h42);
  step();
  request_abort(AbortLd1, 0, CAUSE_CONFLICT_SIB, 0, addr_for(1, 5), 1);
  step();
  idle(2);
  expect_last(0, CAUSE_CONFLICT_SIB);
  close_thread(0);
endtask

task automatic test_stale();
  phase = "stale";
  begin_tx(1);
  commit_tx(1);
  begin_tx(1);
  request_abort(AbortSnp, 1, CAUSE_CONFLICT_EXT, 1);
  step();
  step();
  expect_eq("stale request dropped", threads[1].doomed, 0);
  commit_tx(1);
  request_abort(AbortSnp, 1, CAUSE_CONFLICT_EXT);
  step();
  step();
  expect_eq("idle thread not aborted", threads[1].doomed, 0);
endtask

task automatic test_commit_race();
  phase = "commit race";

  // Abort and commit ready in one cycle: the abort wins
  begin_tx(0);
  store_empty[0] = 0;
  op(0, OP_TXEND);
  step();
  idle(4);
  store_empty[0] = 1;
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT, 0, addr_for(2, 9), 1);
  step();
  idle(3);
  expect_last(0, CAUSE_CONFLICT_EXT);
  expect_eq("closed", threads[0].depth, 0);

  // An abort one cycle after the commit decision is dropped
  begin_tx(0);
  store_empty[0] = 0;
  op(0, OP_TXEND);
  step();
  idle(4);
  store_empty[0] = 1;
  step();
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT, 0, addr_for(2, 10), 1);
  step();
  idle(3);
  expect_last(0, CAUSE_CONFLICT_EXT);
  expect_eq("closed", threads[0].depth, 0);

  // Both threads commit and abort in one cycle
  begin_tx(0);
  begin_tx(1);
  store_empty = '0;
  op(0, OP_TXEND);
  step();
  op(1, OP_TXEND);
  step();
  idle(3);
  store_empty[0] = 1;
  request_abort(AbortSnp, 1, CAUSE_CONFLICT_EXT);
  step();
  store_empty = '1;
  idle(4);
endtask

// ===========================================================================
// Capacity
// ===========================================================================

task automatic test_capacity();
  phase = "capacity";
  fill_cache();

  // 32 distinct lines pass, two load pipes on one line count once
  begin_tx(0, 1);
  set_bits(UpdateLd0, UPD_SET_READ, 0, 2'b01, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 0, 2'b01, 2'b00);
  step();
  for (int index = 1; index < Limit; index++) begin
    if (index % 3 == 0) set_bits(UpdateSt, UPD_SET_WRITE, index, 2'b00, 2'b01);
    else set_bits(UpdateLd1, UPD_SET_READ, index, 2'b01, 2'b00);
    step();
  end
  set_bits(UpdateLd0, UPD_SET_READ, 0, 2'b01, 2'b00);
  set_bits(UpdateSt, UPD_SET_WRITE, 1, 2'b00, 2'b01);
  step();
  idle(3);
  expect_eq("32 lines", threads[0].doomed, 0);

  // The 33rd line aborts
  set_bits(UpdateLd0, UPD_SET_READ, Limit, 2'b01, 2'b00);
  step();
  idle(3);
  expect_last(0, CAUSE_CAPACITY);
  close_thread(0);
  fill_cache();

  // An unconstrained transaction has no line limit
  begin_tx(1, 0);
  for (int index = 0; index < Limit + 8; index++) begin
    set_bits(UpdateLd1, UPD_SET_READ, index, 2'b10, 2'b00);
    step();
  end
  idle(3);
  expect_eq("unconstrained", threads[1].doomed, 0);
  commit_tx(1);

  // An install with R counts as a new line
  begin_tx(1, 1);
  for (int index = 0; index < Limit; index++) begin
    set_bits(UpdateLd1, UPD_SET_READ, index, 2'b10, 2'b00);
    step();
  end
  install(Sets - 1, 0, addr_for(Sets - 1, 900), 1, 2'b10, 2'b00);
  step();
  idle(3);
  expect_last(1, CAUSE_CAPACITY);
  close_thread(1);
  sweep();
endtask

// ===========================================================================
// Escalation and the RETRY window
// ===========================================================================

task automatic fail_constrained(int t);
  begin_tx(t, 1);
  request_abort(AbortSnp, t, CAUSE_CONFLICT_EXT);
  step();
  step();
  close_thread(t);
endtask

task automatic test_escalation();
  longint opened;
  phase = "escalation";
  for (int attempt = 0; attempt < Escalate; attempt++) fail_constrained(0);
  run_op(0, OP_TXSTAT);
  expect_eq("retry hint", rsp[0].retry, RETRY_TOKEN);

  // An unconstrained transaction neither escalates nor changes the count
  begin_tx(0, 0);
  expect_eq("unconstrained not escalated", threads[0].escalated, 0);
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT);
  step();
  close_thread(0);
  expect_eq("count kept", threads[0].aborts, Escalate);

  // The escalated TXBEGIN is answered after the grant
  begin_tx(0, 1);
  expect_eq("escalated", threads[0].escalated, 1);
  expect_eq("token granted", acquired, 1);

  // Conflicts are held off inside the window
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT);
  step();
  opened = cycle - 1;
  expect_eq("held", threads[0].doomed, 0);
  request_abort(AbortLd1, 0, CAUSE_CONFLICT_SIB);
  step();
  while (cycle < opened + Window - 1) step();
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT);
  step();
  step();
  expect_eq("held at the last cycle", threads[0].doomed, 0);
  expect_eq("window closed", threads[0].window_opened && window_closed(0, cycle), 1);
  request_abort(AbortSnp, 0, CAUSE_CONFLICT_EXT);
  step();
  step();
  expect_eq("aborted after the window", threads[0].doomed, 1);
  idle(8);
  expect_eq("window close wakes stores", wakes >= 1, 1);
  expect_eq("token released", release_due[0], 0);
  close_thread(0);

  // A commit clears the count and releases the token
  begin_tx(0, 1);
  expect_eq("escalated again", threads[0].escalated, 1);
  request_abort(AbortSt, 0, CAUSE_CAPACITY);
  step();
  idle(8);
  close_thread(0);
  begin_tx(0, 1);
  expect_eq("escalated a third time", threads[0].escalated, 1);

  // The sibling waits for the token until its release is answered
  for (int attempt = 0; attempt < Escalate; attempt++) fail_constrained(1);
  op(1, OP_TXBEGIN, 1);
  step();
  idle(20);
  expect_eq("sibling waits", threads[1].depth, 0);
  commit_tx(0);
  expect_eq("count cleared", threads[0].aborts, 0);
  idle(30);
  expect_eq("sibling escalated", threads[1].escalated, 1);
  commit_tx(1);
  idle(10);
  expect_eq("every release answered", release_due, 0);
endtask

// Thread 0 escalated, a conflict from opener opens the window, and two
// conflicts from source follow in consecutive cycles. The first is decided in
// the last cycle of the window and is held, the second is decided in the
// first cycle after it and aborts the holder. A snoop request reaches stv_abt
// one cycle after its decision.
task automatic window_edge(int opener, int source);
  abort_cause_e opener_cause;
  abort_cause_e source_cause;
  longint       opened;
  int           offset;
  opener_cause = opener == AbortSnp ? CAUSE_CONFLICT_EXT : CAUSE_CONFLICT_SIB;
  source_cause = source == AbortSnp ? CAUSE_CONFLICT_EXT : CAUSE_CONFLICT_SIB;
  offset = Window - 1 + (source == AbortSnp) - (opener == AbortSnp);

  begin_tx(0, 1);
  expect_eq("edge escalated", threads[0].escalated, 1);
  opened = cycle;
  request_abort(opener, 0, opener_cause, 0, addr_for(1, 11), 1);
  step();
  while (cycle < opened + offset) step();
  request_abort(source, 0, source_cause, 0, addr_for(2, 12), 1);
  step();
  request_abort(source, 0, source_cause, 0, addr_for(3, 13), 1);
  step();
  step();
  expect_eq("edge aborted", threads[0].doomed, 1);
  expect_last(0, source_cause);
  expect_eq("edge conflict address", threads[0].conflict_addr, addr_for(3, 13));
  close_thread(0);
  idle(8);
endtask

task automatic test_window_edge();
  phase = "window edge";
  for (int attempt = 0; attempt < Escalate; attempt++) fail_constrained(0);
  window_edge(AbortSnp, AbortSnp);
  window_edge(AbortSnp, AbortLd1);
  window_edge(AbortSt, AbortSnp);
  window_edge(AbortSt, AbortLd0);
endtask

// ===========================================================================
// State word parity and injection
// ===========================================================================

task automatic test_state_parity();
  int index = 9;
  longint injected;
  phase = "state parity";
  fill_cache();
  begin_tx(0);
  begin_tx(1);
  set_bits(UpdateSt, UPD_SET_WRITE, index, 2'b00, 2'b01);
  step();

  // Flip W0 on the next write of the line, so the flash sees a bad word
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_STATE;
  inject.bits = 2'b01;
  inject.pos0 = 7'd0;
  set_bits(UpdateLd0, UPD_SET_READ, index, 2'b01, 2'b00);
  step();
  injected = cycle - 1;
  lines[index].wr[0] = 0;
  seal_line = index;
  seal_at = injected + 1;
  expect_parity = '1;
  step();
  expect_eq("state inject done", inject_valid, 0);
  expect_parity = '1;
  idle(5);
  expect_last(0, CAUSE_TXS_PARITY);
  expect_last(1, CAUSE_TXS_PARITY);
  expect_eq("kept valid", lines[index].valid, 1);
  expect_eq("error mark", lines[index].error, 1);
  expect_eq("state parity event", txs_events, 1);
  expect_eq("state parity address known", last_txs_err.addr_valid, 1);
  expect_eq("state parity address", last_txs_err.addr, {lines[index].addr, 6'd0});
  expect_eq("state parity set", last_txs_err.set, index / Ways);
  expect_eq("state parity way", last_txs_err.way, index % Ways);
  close_thread(0);
  close_thread(1);
  sweep();

  // The mark stays until the line is invalidated
  set_bits(UpdateSnp, UPD_INVALIDATE, index, 2'b00, 2'b00);
  step();
  sweep();

  // Snoop lookups hold the tag read off while the line is reinstalled, so
  // the event carries no address
  index = 13;
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_STATE;
  inject.bits = 2'b01;
  inject.pos0 = 7'd5;
  set_bits(UpdateLd0, UPD_SET_READ, index, 2'b00, 2'b00);
  lookup_valid[LookupSnp] = 1;
  lookup_req[LookupSnp].addr = lines[index].addr;
  step();
  lines[index].excl = !lines[index].excl;
  lines[index].valid = valid_vote(lines[index].valid, lines[index].dirty, lines[index].excl);
  seal_line = index;
  seal_at = cycle;
  for (int wait_cycle = 0; wait_cycle < 4; wait_cycle++) begin
    lookup_valid[LookupSnp] = 1;
    lookup_req[LookupSnp].addr = lines[index].addr;
    if (wait_cycle <= 1) expect_parity = '1;
    if (wait_cycle == 2) install(index / Ways, index % Ways, addr_for(index / Ways, 777));
    step();
  end
  idle(4);
  expect_eq("second state parity event", txs_events, 2);
  expect_eq("address of a reinstalled line", last_txs_err.addr_valid, 0);
  expect_eq("set of a reinstalled line", last_txs_err.set, index / Ways);
  expect_eq("way of a reinstalled line", last_txs_err.way, index % Ways);
  sweep();
endtask

// ===========================================================================
// Tag lookups, victims and parity repair
// ===========================================================================

task automatic test_lookup();
  phase = "lookup";
  fill_cache();
  check_lookups = 1;
  for (int round = 0; round < 400; round++) begin
    for (int port = 0; port < LookupPorts; port++) begin
      int index = $urandom_range(0, Lines - 1);
      lookup_valid[port] = $urandom_range(0, 3) != 0;
      lookup_req[port].addr = $urandom_range(0, 3) == 0 ?
          addr_for(index / Ways, 2000 + $urandom_range(0, 9)) : lines[index].addr;
    end
    if ($urandom_range(0, 3) == 0) begin
      int index = $urandom_range(0, Lines - 1);
      install(index / Ways, index % Ways, addr_for(index / Ways, 3000 + round));
    end
    if ($urandom_range(0, 1) == 0) begin
      victim_valid = 1;
      victim.set   = set_t'($urandom_range(0, Sets - 1));
    end
    step();
  end
endtask

task automatic test_victim();
  int set = 5;
  phase = "victim";
  fill_cache();
  check_lookups = 1;
  begin_tx(0);
  begin_tx(1);

  // Classes in set 5: way 0 W, way 1 R, way 2 untracked, way 3 invalid
  set_bits(UpdateSt, UPD_SET_WRITE, set * Ways + 0, 2'b00, 2'b01);
  set_bits(UpdateLd0, UPD_SET_READ, set * Ways + 1, 2'b01, 2'b00);
  set_bits(UpdateSnp, UPD_INVALIDATE, set * Ways + 3, 2'b00, 2'b00);
  step();
  victim_valid = 1;
  victim.set   = set_t'(set);
  step();
  step();

  // A pending store blocks the invalid way, then the untracked one
  sdb_slot[0].valid = 1;
  sdb_slot[0].set = set_t'(set);
  sdb_slot[0].way = way_t'(3);
  victim_valid = 1;
  victim.set = set_t'(set);
  step();
  step();
  sdb_slot[1].valid = 1;
  sdb_slot[1].set = set_t'(set);
  sdb_slot[1].way = way_t'(2);
  victim_valid = 1;
  victim.set = set_t'(set);
  step();
  step();
  set_bits(UpdateLd1, UPD_SET_READ, set * Ways + 1, 2'b10, 2'b00);
  victim_valid = 1;
  victim.set   = set_t'(set);
  step();
  step();

  // Only the W way is left, then nothing
  sdb_slot[2].valid = 1;
  sdb_slot[2].set = set_t'(set);
  sdb_slot[2].way = way_t'(1);
  victim_valid = 1;
  victim.set = set_t'(set);
  step();
  step();
  sdb_slot[3].valid = 1;
  sdb_slot[3].set = set_t'(set);
  sdb_slot[3].way = way_t'(0);
  victim_valid = 1;
  victim.set = set_t'(set);
  step();
  step();
  sdb_slot = '0;

  // A snoop lookup takes the read port, so the request is taken and gets no
  // answer
  victim_valid = 1;
  victim.set = set_t'(set);
  lookup_valid[LookupSnp] = 1;
  lookup_req[LookupSnp].addr = lines[set*Ways+1].addr;
  #1;
  expect_eq("victim taken beside a snoop lookup", victim_ready, 1);
  step();
  step();
  expect_eq("no victim answer beside a snoop lookup", victim_rsp_valid, 0);
  close_thread(0);
  close_thread(1);
endtask

// A store or load updates a way in the cycle its set's victim request is
// accepted. The answer, two cycles later, must see the new W or R bit and the
// new store data buffer entry, which reaches sdb_slot_i only in the next cycle.
task automatic victim_meet(int set, line_update_e kind, int port, bit [1:0] rd, bit [1:0] wr,
                           bit slot, int want_way);
  int index = set * Ways + Ways - 1;
  victim_valid = 1;
  victim.set   = set_t'(set);
  set_bits(port, kind, index, rd, wr);
  update[port].addr = lines[index].addr;
  step();
  if (slot) begin
    sdb_slot[0].valid = 1;
    sdb_slot[0].set   = set_t'(set);
    sdb_slot[0].way   = way_t'(Ways - 1);
  end
  step();
  #1;
  checks++;
  if (!victim_rsp_valid) begin
    fail($sformatf("no victim in set %0d", set));
  end else if (want_way >= 0 && int'(victim_rsp.way) != want_way) begin
    fail($sformatf("set %0d victim way %0d, expected %0d", set, victim_rsp.way, want_way));
  end else if (want_way < 0 && int'(victim_rsp.way) == Ways - 1) begin
    fail($sformatf("set %0d victim is the way updated at acceptance", set));
  end else if (int'(victim_rsp.way) == Ways - 1 &&
             ((victim_rsp.state.rd & rd) != rd || (victim_rsp.state.wr & wr) != wr)) begin
    fail($sformatf("set %0d victim state %p misses the update", set, victim_rsp.state));
  end
  step();
  sdb_slot = '0;
endtask

task automatic test_victim_meet();
  phase = "victim meet";
  fill_cache();
  check_lookups = 1;
  begin_tx(0);
  begin_tx(1);

  // Every way but the last of sets 7 and 8 read by thread 1
  for (int set = 7; set <= 8; set++) begin
    for (int way = 0; way < Ways - 1; way++) begin
      set_bits(UpdateLd0, UPD_SET_READ, set * Ways + way, 2'b10, 2'b00);
      step();
    end
  end

  // A tracked store that sets W and takes a slot leaves an R way as victim
  victim_meet(7, UPD_SET_WRITE, UpdateSt, 2'b00, 2'b01, 1, -1);

  // An untracked store that takes a slot has its untracked way passed over
  victim_meet(8, UPD_SET_WRITE, UpdateSt, 2'b00, 2'b00, 1, -1);

  // Every way but the last of set 9 written by thread 1, then a load of the
  // last sets R, which the answer must carry
  for (int way = 0; way < Ways - 1; way++) begin
    set_bits(UpdateMshr, UPD_SET_WRITE, 9 * Ways + way, 2'b00, 2'b10);
    step();
  end
  victim_meet(9, UPD_SET_READ, UpdateLd0, 2'b01, 2'b00, 0, Ways - 1);

  // Every way but the last of set 10 read by thread 1, then W set on the
  // last by the MSHR port, which blocks no way. The answer must not take the
  // new W line for an untracked one.
  for (int way = 0; way < Ways - 1; way++) begin
    set_bits(UpdateLd0, UPD_SET_READ, 10 * Ways + way, 2'b10, 2'b00);
    step();
  end
  victim_meet(10, UPD_SET_WRITE, UpdateMshr, 2'b00, 2'b01, 0, -1);

  close_thread(0);
  close_thread(1);
endtask

task automatic test_tag_repair();
  int index = 6 * Ways + 2;
  line_addr_t addr = addr_for(6, 4321);
  phase = "tag repair";
  fill_cache();
  check_lookups = 1;

  // One bad copy: replay, repair, then a clean hit
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_TAG;
  inject.copies = 4'b0010;
  inject.bits = 2'b01;
  inject.pos0 = 7'd3;
  install(6, 2, addr);
  step();
  tag_errors_expected = 1;
  lookup_valid[LookupLd1] = 1;
  lookup_req[LookupLd1].addr = addr;
  lookup_valid[LookupLd0] = 1;
  lookup_req[LookupLd0].addr = addr;
  step();
  expect_eq("tag inject done", inject_valid, 0);
  expect_eq("bad copy replays", lookup_rsp[LookupLd1].tag_error, 1);
  expect_eq("good copy hits", lookup_rsp[LookupLd0].hit, 1);
  idle(4);
  tag_errors_expected = 0;
  lookup_valid[LookupLd1] = 1;
  lookup_req[LookupLd1].addr = addr;
  step();
  step();
  expect_eq("repaired copy hits", lookup_rsp[LookupLd1].hit, 1);
  expect_eq("one tag event", tag_events, 1);
  expect_eq("no kill", kills, 0);

  // Every copy bad on a line read by thread 0: the line is lost and thread 0
  // aborts with ECC
  begin_tx(0);
  inject_valid  = 1;
  inject.copies = 4'b1111;
  inject.pos0   = 7'd7;
  install(6, 2, addr, 1, 2'b01, 2'b00);
  step();
  tag_errors_expected = 1;
  lookup_valid[LookupSt] = 1;
  lookup_req[LookupSt].addr = addr;
  step();
  idle(6);
  tag_errors_expected = 0;
  expect_eq("line lost", kills, 1);
  expect_eq("line invalid", lines[index].valid, 0);
  expect_last(0, CAUSE_ECC);
  expect_eq("two tag events", tag_events, 2);
  close_thread(0);

  // Every copy bad again, and an install of the way in the kill cycle, the
  // fourth after the lookup, keeps its new line
  inject_valid  = 1;
  inject.copies = 4'b1111;
  inject.pos0   = 7'd7;
  install(6, 2, addr);
  step();
  tag_errors_expected = 1;
  lookup_valid[LookupSt] = 1;
  lookup_req[LookupSt].addr = addr;
  step();
  idle(3);
  expect_eq("kill in the fourth cycle", kill_valid, 1);
  install(6, 2, addr_for(6, 4322));
  step();
  idle(2);
  tag_errors_expected = 0;
  expect_eq("second kill", kills, 2);
  expect_eq("installed line kept", lines[index].valid, 1);
  lookup_valid[LookupLd0] = 1;
  lookup_req[LookupLd0].addr = addr_for(6, 4322);
  step();
  expect_eq("installed line hits", lookup_rsp[LookupLd0].hit, 1);
  step();
  check_lookups = 0;
endtask

// ===========================================================================
// Random sequences
// ===========================================================================

task automatic random_cycle(int cycles);
  store_op_e ops[6] = '{OP_TXBEGIN, OP_TXEND, OP_TXABORT, OP_TXSUSPEND, OP_TXRESUME, OP_TXSTAT};
  abort_cause_e causes[6] = '{
      CAUSE_ECC,
      CAUSE_FABRIC,
      CAUSE_CONFLICT_EXT,
      CAUSE_CONFLICT_SIB,
      CAUSE_CONFLICT_SELF,
      CAUSE_CAPACITY
  };
  for (int count = 0; count < cycles; count++) begin
    int t = $urandom_range(0, 1);
    int used[int];
    bit upgraded;

    // TX operations, weighted towards TXBEGIN and TXEND
    if (!threads[t].pending && $urandom_range(0, 3) == 0) begin
      int pick = $urandom_range(0, 19);
      store_op_e code;
      if (pick < 7) code = (threads[t].depth >= MaxDepth - 2 && pick < 5) ? OP_TXEND : OP_TXBEGIN;
      else if (pick < 15) code = OP_TXEND;
      else code = ops[pick-14];
      op(t, code, $urandom_range(0, 2) != 0, 8'($urandom));
    end

    // Abort requests, sometimes stale, sometimes several at once
    for (int source = 0; source < Sources; source++) begin
      if ($urandom_range(0, 60) == 0) begin
        int victim_thread = $urandom_range(0, 1);
        request_abort(source, victim_thread, causes[$urandom_range(0, 5)], $urandom_range(0, 9
                      ) == 0, addr_for($urandom_range(0, Sets - 1), $urandom_range(0, 999)),
                      $urandom_range(0, 1), $urandom_range(0, 1));
      end
    end

    // Line updates that keep the port and ownership rules
    upgraded = 0;
    for (int port = 0; port < UpdatePorts; port++) begin
      int index = $urandom_range(0, Lines - 1);
      int owner = $urandom_range(0, 1);
      bit tracked;
      if (used.exists(index) || $urandom_range(0, 2) != 0) continue;
      if (port == UpdateMshr && upgraded) continue;
      tracked = threads[owner].depth != 0 && !threads[owner].doomed && !threads[owner].suspended;
      case (port)
        UpdateLd0, UpdateLd1: begin
          if (lines[index].valid && tracked && lines[index].wr[!owner] == 0) begin
            set_bits(port, UPD_SET_READ, index, owner == 0 ? 2'b01 : 2'b10, 2'b00);
            used[index] = 1;
          end
        end
        // A store hits only an exclusive line. A shared line it finds is
        // upgraded through the MSHR port, and the store tries one more line.
        UpdateSt: begin
          if (lines[index].valid && !lines[index].excl) begin
            set_bits(UpdateMshr, UPD_UPGRADE, index, 2'b00, 2'b00);
            used[index] = 1;
            upgraded = 1;
            random_upgrades++;
            index = $urandom_range(0, Lines - 1);
            if (used.exists(index)) continue;
          end
          if (lines[index].valid && lines[index].excl && lines[index].wr[!owner] == 0 &&
                lines[index].rd[!owner] == 0 && !(threads[owner].pending &&
                threads[owner].op.op == OP_TXEND)) begin
            set_bits(port, UPD_SET_WRITE, index, 2'b00,
                     tracked ? (owner == 0 ? 2'b01 : 2'b10) : 2'b00);
            used[index] = 1;
            random_stores++;
          end
        end
        UpdateSnp: begin
          if (lines[index].rd == 0 && lines[index].wr == 0) begin
            set_bits(port, $urandom_range(0, 1) ? UPD_INVALIDATE : UPD_DOWNGRADE, index, 2'b00,
                     2'b00);
            used[index] = 1;
          end
        end
        UpdateMshr: begin
          if (!lines[index].valid) begin
            install(index / Ways, index % Ways, addr_for(index / Ways, $urandom_range(0, 4095)),
                    $urandom_range(0, 1), tracked ? (owner == 0 ? 2'b01 : 2'b10) : 2'b00);
            used[index] = 1;
          end else begin
            set_bits(port, $urandom_range(0, 1) ? UPD_CLEAN : UPD_UPGRADE, index, 2'b00, 2'b00);
            used[index] = 1;
          end
        end
        // The scrubber and the load fixes invalidate clean lines outside
        // every write set, whose R bits go to the signatures
        default: begin
          if (lines[index].valid && lines[index].wr == 0 && $urandom_range(0, 7) == 0) begin
            invalidate_line(port, index);
            used[index] = 1;
          end
        end
      endcase
    end

    // A commit sometimes has to wait for its stores
    if ($urandom_range(0, 7) == 0) store_empty[t] = !store_empty[t];
    if (!store_empty[!t] && $urandom_range(0, 3) == 0) store_empty[!t] = 1;
    step();
  end
endtask

task automatic test_random(int cycles);
  phase = "random";
  fill_cache();
  random_cycle(cycles);
  $display("txs_abt: %0d stores and %0d store upgrades in the random test", random_stores,
           random_upgrades);
  $display("txs_abt: %0d signature inserts in the random test", sig_inserts);
  store_empty = '1;
  close_thread(0);
  close_thread(1);
  sweep();
endtask

// ===========================================================================
// Signature inserts of invalidated lines
// ===========================================================================

task automatic test_invalidate_insert();
  phase = "invalidate insert";
  fill_cache();
  begin_tx(0);
  begin_tx(1);
  set_bits(UpdateLd0, UPD_SET_READ, 3, 2'b01, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 3, 2'b10, 2'b00);
  set_bits(UpdateSt, UPD_SET_WRITE, 21, 2'b00, 2'b01);
  step();
  set_bits(UpdateLd1, UPD_SET_READ, 12, 2'b10, 2'b00);
  step();

  // Three invalidations in one cycle, two of them of read lines
  invalidate_line(UpdateLd0, 3);
  invalidate_line(UpdateData, 12);
  invalidate_line(UpdateSnp, 30);
  step();
  step();
  expect_eq("inserts of read lines", sig_inserts, 2);

  // A rollback clears W lines without an insert
  request_abort(AbortSt, 0, CAUSE_CONFLICT_SIB);
  step();
  idle(4);
  expect_eq("no insert by a rollback", sig_inserts, 2);
  expect_eq("rolled back line", lines[21].valid, 0);
  close_thread(0);
  close_thread(1);
  sweep();
endtask

// An invalidation in the cycle of its reader's flash, or later while the
// reader is doomed, sends no insert, because the signature it would reach has
// already been cleared
task automatic wait_flash(int t);
  int waited = 0;
  while (!(flash.commit[t] || flash.rollback[t]) && waited < 20) begin
    step();
    waited++;
  end
  expect_eq($sformatf("flash[%0d] seen", t), flash.commit[t] || flash.rollback[t], 1);
endtask

task automatic test_insert_after_flash();
  phase = "insert after flash";
  fill_cache();
  begin_tx(0);
  begin_tx(1);
  set_bits(UpdateLd0, UPD_SET_READ, 2, 2'b10, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 6, 2'b10, 2'b00);
  step();
  set_bits(UpdateLd0, UPD_SET_READ, 10, 2'b10, 2'b00);
  set_bits(UpdateLd1, UPD_SET_READ, 14, 2'b01, 2'b00);
  step();
  sweep();

  // The cycle before the rollback still inserts, and stv_sig drops it on
  // arrival
  request_abort(AbortSt, 1, CAUSE_CONFLICT_SIB, 0, lines[2].addr, 1);
  invalidate_line(UpdateLd0, 2);
  step();
  expect_eq("rollback after the request", flash.rollback[1], 1);
  expect_eq("insert before the rollback", sig_insert_valid[UpdateLd0], 1);
  expect_eq("insert thread before the rollback", sig_insert[UpdateLd0].thread, 2'b10);
  invalidate_line(UpdateData, 6);
  step();
  expect_eq("no insert in the rollback cycle", sig_insert_valid[UpdateData], 0);
  expect_eq("doomed reader", threads[1].doomed, 1);
  invalidate_line(UpdateLd1, 10);
  step();
  expect_eq("no insert for a doomed reader", sig_insert_valid[UpdateLd1], 0);
  close_thread(1);

  // The same for a commit
  store_empty[0] = 0;
  op(0, OP_TXEND);
  step();
  idle(2);
  store_empty[0] = 1;
  wait_flash(0);
  expect_eq("commit flash", flash.commit[0], 1);
  invalidate_line(UpdateSnp, 14);
  step();
  expect_eq("no insert in the commit cycle", sig_insert_valid[UpdateSnp], 0);
  expect_eq("inserts in all", sig_inserts, 1);
  sweep();
endtask

// ===========================================================================
// Valid bit upsets
// ===========================================================================

// Arm a flip of the valid bit for the next single-line write
task automatic arm_valid_flip();
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_STATE;
  inject.bits = 2'b01;
  inject.pos0 = 7'd7;
endtask

// Lookups of the line and victim requests of its set in every cycle around
// the flip, so that a way taken for invalid shows as a miss or a victim
task automatic probe_line(int index, line_addr_t addr, int cycles);
  repeat (cycles) begin
    lookup_valid[LookupLd0] = 1;
    lookup_req[LookupLd0].addr = addr;
    lookup_valid[LookupSt] = 1;
    lookup_req[LookupSt].addr = addr;
    if (victim_ready) begin
      victim_valid = 1;
      victim.set   = set_t'(index / Ways);
    end
    step();
  end
endtask

task automatic flip_valid(int index, int port, line_update_e kind, bit [1:0] rd, bit [1:0] wr);
  line_addr_t addr = lines[index].addr;
  arm_valid_flip();
  set_bits(port, kind, index, rd, wr);
  update[port].addr = addr;
  lookup_valid[LookupLd0] = 1;
  lookup_req[LookupLd0].addr = addr;
  step();
  expect_eq("state error beside the flip", lookup_rsp[LookupLd0].state_error, 1);
  seal_line = index;
  seal_at = cycle;
  expect_parity = '1;
  probe_line(index, addr, 1);
  expect_eq("valid inject done", inject_valid, 0);
  expect_parity = '1;
  probe_line(index, addr, 4);
  idle(3);
endtask

task automatic test_valid_flip();
  int dirty_line = 9;
  int clean_line = 22;
  int gone_line = 41;
  phase = "valid flip";
  fill_cache();
  check_lookups = 1;

  // A plain store makes the line dirty, and the R bit of a tracked load
  // carries the flip. The line stays valid, is marked and is flushed.
  set_bits(UpdateSt, UPD_SET_WRITE, dirty_line, 2'b00, 2'b00);
  step();
  begin_tx(0);
  flip_valid(dirty_line, UpdateLd0, UPD_SET_READ, 2'b01, 2'b00);
  expect_last(0, CAUSE_TXS_PARITY);
  expect_eq("tracked load line valid", lines[dirty_line].valid, 1);
  expect_eq("tracked load line marked", lines[dirty_line].error, 1);
  expect_eq("tracked load line flushed", flush_valid, 1);
  expect_eq("flush set", flush_set, dirty_line / Ways);
  expect_eq("flush way", flush_way, dirty_line % Ways);
  close_thread(0);

  // The flush invalidates the line
  invalidate_line(UpdateMshr, dirty_line);
  step();
  step();
  expect_eq("flushed line gone", flush_valid, 0);
  sweep();

  // The first plain store to an exclusive clean line carries the flip
  flip_valid(clean_line, UpdateSt, UPD_SET_WRITE, 2'b00, 2'b00);
  expect_eq("stored line valid", lines[clean_line].valid, 1);
  expect_eq("stored line dirty", lines[clean_line].dirty, 1);
  expect_eq("stored line flushed", flush_valid, 1);
  expect_eq("stored line flush set", flush_set, clean_line / Ways);
  expect_eq("stored line flush way", flush_way, clean_line % Ways);
  invalidate_line(UpdateMshr, clean_line);
  step();
  step();
  sweep();

  // A flip that came with the invalidation is logged and aborts, but the
  // line stays invalid and nothing is flushed
  flip_valid(gone_line, UpdateSnp, UPD_INVALIDATE, 2'b00, 2'b00);
  expect_eq("invalidated line", lines[gone_line].valid, 0);
  expect_eq("invalidated line not flushed", flush_valid, 0);
  sweep();
  expect_eq("valid flip events", txs_events, 3);
endtask

// ===========================================================================
// Victim choice beside a failing snoop copy entry
// ===========================================================================

// Install a line whose snoop copy entry fails parity
task automatic install_bad_entry(int set, int way, line_addr_t addr);
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_TAG;
  inject.copies = 4'b1000;
  inject.bits = 2'b01;
  inject.pos0 = 7'd3;
  install(set, way, addr);
  step();
  snoop_entry_bad[set*Ways+way] = 1;
  step();
  expect_eq("snoop entry inject done", inject_valid, 0);
endtask

// Ask for a victim and step to the cycle of its answer
task automatic ask_victim(int set, bit forced = 0, int way = 0, logic [Ways-1:0] held = '0);
  while (!victim_ready) step();
  victim_valid = 1;
  victim.set = set_t'(set);
  victim.forced = forced;
  victim.way = way_t'(way);
  victim.held[Ways-1:0] = held;
  step();
  step();
endtask

task automatic expect_victim(string name, int way);
  checks++;
  if (way < 0 && victim_rsp_valid) begin
    fail($sformatf("%s answered way %0d, expected no answer", name, victim_rsp.way));
  end else if (way >= 0 && !victim_rsp_valid) begin
    fail($sformatf("%s not answered, expected way %0d", name, way));
  end else if (way >= 0 && int'(victim_rsp.way) != way) begin
    fail($sformatf("%s answered way %0d, expected %0d", name, victim_rsp.way, way));
  end
endtask

// The read of a failing entry starts its repair, after which the way can be
// chosen again
task automatic wait_entry_repair(string name, int index, int events);
  idle(8);
  snoop_entry_bad[index] = 0;
  expect_eq({name, " repair events"}, tag_events, events);
  expect_eq({name, " no kill"}, kills, 0);
endtask

task automatic test_victim_bad_entry();
  int set = 11;
  int bad_way = 1;
  int index = set * Ways + bad_way;
  logic [Ways-1:0] others = ~(Ways'(1) << bad_way);
  phase = "victim bad entry";
  fill_cache();
  check_lookups = 1;
  begin_tx(0);

  // Every other way of the set read by thread 0, so the untracked line is
  // the best choice whenever its entry passes
  for (int way = 0; way < Ways; way++) begin
    if (way == bad_way) continue;
    set_bits(UpdateLd0, UPD_SET_READ, set * Ways + way, 2'b01, 2'b00);
    step();
  end

  // A plain request takes another way
  install_bad_entry(set, bad_way, addr_for(set, 5001));
  ask_victim(set);
  checks++;
  if (!victim_rsp_valid) fail("plain request beside a bad entry not answered");
  else if (int'(victim_rsp.way) == bad_way) fail("plain request answered the bad entry");
  wait_entry_repair("plain", index, 1);
  ask_victim(set);
  expect_victim("plain request after the repair", bad_way);

  // A forced request for another way is answered, one for the bad way is not
  install_bad_entry(set, bad_way, addr_for(set, 5002));
  ask_victim(set, 1, 3);
  expect_victim("forced request beside a bad entry", 3);
  wait_entry_repair("forced beside", index, 2);
  install_bad_entry(set, bad_way, addr_for(set, 5003));
  ask_victim(set, 1, bad_way);
  expect_victim("forced request for a bad entry", -1);
  wait_entry_repair("forced", index, 3);
  ask_victim(set, 1, bad_way);
  expect_victim("forced request after the repair", bad_way);

  // With every other way held nothing is left
  install_bad_entry(set, bad_way, addr_for(set, 5004));
  ask_victim(set, 0, 0, others);
  expect_victim("held request beside a bad entry", -1);
  wait_entry_repair("held", index, 4);
  ask_victim(set, 0, 0, others);
  expect_victim("held request after the repair", bad_way);

  close_thread(0);
  check_lookups = 0;
endtask

// ===========================================================================
// State flop upsets between writes
// ===========================================================================

typedef logic [Sets-1:0][Ways-1:0] line_plane_t;

// Invert one flop of a line's state word, numbered as by the STATE injection
// target. The flop keeps the value until the next edge writes the word.
task automatic upset_flop(int index, int position);
  line_plane_t hit = '0;
  hit[index/Ways][index%Ways] = 1'b1;
  case (position)
    0: u_txs.wr_q[0] = u_txs.wr_q[0] ^ hit;
    1: u_txs.wr_q[1] = u_txs.wr_q[1] ^ hit;
    2: u_txs.rd_q[0] = u_txs.rd_q[0] ^ hit;
    3: u_txs.rd_q[1] = u_txs.rd_q[1] ^ hit;
    4: u_txs.error_q = u_txs.error_q ^ hit;
    5: u_txs.excl_q = u_txs.excl_q ^ hit;
    6: u_txs.dirty_q = u_txs.dirty_q ^ hit;
    7: u_txs.valid_q = u_txs.valid_q ^ hit;
    default: u_txs.parity_q = u_txs.parity_q ^ hit;
  endcase
endtask

// The word as every read takes it from the cycle of the upset, sealed at its
// end
task automatic upset_model(int index, int position);
  model_line_t line = lines[index];
  bit valid = line.valid;
  case (position)
    0: line.wr[0] = !line.wr[0];
    1: line.wr[1] = !line.wr[1];
    2: line.rd[0] = !line.rd[0];
    3: line.rd[1] = !line.rd[1];
    4: line.error = !line.error;
    5: line.excl = !line.excl;
    6: line.dirty = !line.dirty;
    7: valid = !valid;
    default: ;
  endcase
  line.valid = valid_vote(valid, line.dirty, line.excl);
  lines[index] = line;
  seal_line = index;
  seal_at = cycle;
endtask

// The registered reads taken in the cycle before an upset cannot see it, so
// the lookup ports and the scrub read are kept off the line in that cycle
task automatic park_reads(int index);
  line_addr_t other = lines[(index+Ways)%Lines].addr;
  do begin
    for (int port = 0; port < LookupPorts; port++) begin
      lookup_valid[port] = 1;
      lookup_req[port].addr = other;
    end
    step();
  end while ((cycle - 1) % Lines == index);
endtask

// Upset one bit of a line, by a flop inversion between writes or through the
// injection port on a write, with both threads in a transaction
task automatic upset_case(string name, int index, int position, bit by_port, bit kept,
                          bit tag_known);
  line_addr_t addr = lines[index].addr;
  int events = txs_events;
  begin_tx(0);
  begin_tx(1);
  if (by_port) begin
    inject_valid = 1;
    inject = '0;
    inject.target = INJ_STATE;
    inject.bits = 2'b01;
    inject.pos0 = 7'(position);
    set_bits(UpdateLd0, UPD_SET_READ, index, 2'b00, 2'b00);
    update[UpdateLd0].addr = addr;
    step();
  end else begin
    park_reads(index);
    upset_flop(index, position);
  end
  upset_model(index, position);

  // A word written failing aborts both threads in the cycle in which the
  // flops hold it, so that a commit flash of that cycle becomes a rollback.
  // An upset between writes is found by the check of the stored words, a
  // cycle later.
  expect_parity = by_port ? '1 : '0;
  probe_line(index, addr, 1);
  expect_parity = '1;
  expect_eq({name, " hit after the upset"}, lookup_rsp[LookupLd0].hit, kept);
  if (kept) expect_eq({name, " error mark seen"}, lookup_rsp[LookupLd0].state.error, 1);
  probe_line(index, addr, 4);
  idle(6);

  expect_last(0, CAUSE_TXS_PARITY);
  expect_last(1, CAUSE_TXS_PARITY);
  lookup_valid[LookupLd1] = 1;
  lookup_req[LookupLd1].addr = addr;
  step();
  expect_eq({name, " hit after the seal"}, lookup_rsp[LookupLd1].hit, kept);
  expect_eq({name, " flush"}, flush_valid, kept);
  if (kept) begin
    expect_eq({name, " flush set"}, flush_set, index / Ways);
    expect_eq({name, " flush way"}, flush_way, index % Ways);
  end
  expect_eq({name, " parity event"}, txs_events, events + 1);
  expect_eq({name, " event set"}, last_txs_err.set, index / Ways);
  expect_eq({name, " event way"}, last_txs_err.way, index % Ways);
  if (tag_known) begin
    expect_eq({name, " event address known"}, last_txs_err.addr_valid, 1);
    expect_eq({name, " event address"}, last_txs_err.addr, {addr, 6'd0});
  end
  close_thread(0);
  close_thread(1);

  // The flush ends with the invalidation of the line
  if (kept) begin
    invalidate_line(UpdateMshr, index);
    step();
    step();
    expect_eq({name, " flush done"}, flush_valid, 0);
  end
  sweep();
endtask

task automatic test_valid_upset();
  phase = "valid upset";
  fill_cache();
  check_lookups = 1;

  // A modified line stays valid when its valid or dirty bit is upset
  set_bits(UpdateSt, UPD_SET_WRITE, 9, 2'b00, 2'b00);
  set_bits(UpdateMshr, UPD_SET_WRITE, 13, 2'b00, 2'b00);
  step();
  upset_case("modified valid", 9, 7, 0, 1, 1);
  upset_case("modified dirty", 13, 6, 0, 1, 1);

  // An exclusive clean line is dropped
  upset_case("exclusive valid", 22, 7, 0, 0, 1);

  // An invalid line stays invalid
  invalidate_line(UpdateSnp, 26);
  step();
  upset_case("invalid valid", 26, 7, 0, 0, 0);

  // A shared clean line is dropped when an R bit is upset
  set_bits(UpdateSnp, UPD_DOWNGRADE, 35, 2'b00, 2'b00);
  step();
  upset_case("shared read", 35, 2, 0, 0, 1);

  // The injection port gives the same outcome on a modified line
  set_bits(UpdateSt, UPD_SET_WRITE, 45, 2'b00, 2'b00);
  step();
  upset_case("injected modified valid", 45, 7, 1, 1, 1);
  check_lookups = 0;
endtask

// ===========================================================================
// Readers of a failing word
// ===========================================================================

// Arm a flip of one state-word bit for the next single-line write
task automatic arm_flip(int pos);
  inject_valid = 1;
  inject = '0;
  inject.target = INJ_STATE;
  inject.bits = 2'b01;
  inject.pos0 = 7'(pos);
endtask

// The flip rides on a load's write of the line, and the word fails in the
// next cycle, which the caller is then in
task automatic flip_bit(int index, int pos);
  arm_flip(pos);
  set_bits(UpdateLd0, UPD_SET_READ, index, 2'b00, 2'b00);
  update[UpdateLd0].addr = lines[index].addr;
  step();
  seal_line = index;
  seal_at = cycle;
  expect_parity = '1;
endtask

// The lookup answer of a line's way, for a lookup set in the last cycle
function automatic line_state_t answered(int index);
  return state_word[LookupLd0][index % Ways];
endfunction

task automatic test_failing_word();
  int set = 11;
  int modified = set * Ways;
  int shared_line = 12 * Ways + 1;
  int upgraded = 13 * Ways + 2;
  int stored = 14 * Ways + 3;
  line_addr_t addr;
  phase = "failing word";
  fill_cache();
  check_lookups = 1;
  begin_tx(1);

  // Ways 1 to 3 read by thread 1 and way 0 modified, so that way 0 is the victim
  for (int way = 1; way < Ways; way++) begin
    set_bits(UpdateLd0, UPD_SET_READ, set * Ways + way, 2'b10, 2'b00);
    step();
  end
  set_bits(UpdateSt, UPD_SET_WRITE, modified, 2'b00, 2'b00);
  step();
  idle(2);

  // The dirty bit of the modified line flips in the cycle its set's victim
  // request is taken, so the choice reads the failing word. The vote keeps
  // the line valid, and the answer must carry the mark, because the line
  // leaves only as the poisoned WB_FULL.
  while (!victim_ready) step();
  victim_valid = 1;
  victim.set   = set_t'(set);
  flip_bit(modified, 6);
  lines[modified].dirty = 0;
  step();
  expect_parity = '1;
  checks++;
  if (!victim_rsp_valid || int'(victim_rsp.way) != 0) begin
    fail($sformatf("no victim answer for way 0 of set %0d", set));
  end else begin
    expect_eq("failing victim valid", victim_rsp.state.valid, 1);
    expect_eq("failing victim marked", victim_rsp.state.error, 1);
  end
  idle(5);
  expect_last(1, CAUSE_TXS_PARITY);
  close_thread(1);
  invalidate_line(UpdateMshr, modified);
  step();
  sweep();

  // An UPGRADE that meets an invalidation leaves the exclusive bit clear, in
  // the lookup answer as in the flops
  set_bits(UpdateSnp, UPD_DOWNGRADE, shared_line, 2'b00, 2'b00);
  step();
  addr = lines[shared_line].addr;
  lookup_valid[LookupLd0] = 1;
  lookup_req[LookupLd0].addr = addr;
  invalidate_line(UpdateSnp, shared_line);
  set_bits(UpdateMshr, UPD_UPGRADE, shared_line, 2'b00, 2'b00);
  update[UpdateMshr].addr = addr;
  step();
  expect_eq("upgrade beside an invalidation, valid", answered(shared_line).valid, 0);
  expect_eq("upgrade beside an invalidation, exclusive", answered(shared_line).excl, 0);
  sweep();

  // A shared line whose valid bit flips is taken as invalid, and an UPGRADE
  // in the cycle of the failing word or after it gives it no exclusive bit
  set_bits(UpdateSnp, UPD_DOWNGRADE, upgraded, 2'b00, 2'b00);
  step();
  addr = lines[upgraded].addr;
  flip_bit(upgraded, 7);
  lines[upgraded].valid = 0;
  for (int round = 0; round < 2; round++) begin
    set_bits(UpdateMshr, UPD_UPGRADE, upgraded, 2'b00, 2'b00);
    update[UpdateMshr].addr = addr;
    lookup_valid[LookupLd0] = 1;
    lookup_req[LookupLd0].addr = addr;
    step();
    if (round == 0) expect_parity = '1;
    expect_eq("upgrade of a line taken as invalid, valid", answered(upgraded).valid, 0);
    expect_eq("upgrade of a line taken as invalid, exclusive", answered(upgraded).excl, 0);
  end
  idle(4);
  sweep();

  // An exclusive line whose exclusive bit flips is taken as invalid, but a
  // store that hit it before writes in the cycle of the failing word, so the
  // line stays valid and dirty and leaves through the flush
  addr = lines[stored].addr;
  flip_bit(stored, 5);
  lines[stored].valid = 0;
  set_bits(UpdateSt, UPD_SET_WRITE, stored, 2'b00, 2'b00);
  update[UpdateSt].addr = addr;
  lookup_valid[LookupLd0] = 1;
  lookup_req[LookupLd0].addr = addr;
  step();
  expect_parity = '1;
  expect_eq("store to a failing line, valid", answered(stored).valid, 1);
  expect_eq("store to a failing line, dirty", answered(stored).dirty, 1);
  expect_eq("store to a failing line, marked", answered(stored).error, 1);
  idle(4);
  expect_eq("store to a failing line, flush", flush_valid, 1);
  expect_eq("store to a failing line, flush set", flush_set, stored / Ways);
  expect_eq("store to a failing line, flush way", flush_way, stored % Ways);
  invalidate_line(UpdateMshr, stored);
  step();
  sweep();
  expect_eq("failing word events", txs_events, 3);
endtask

// ===========================================================================
// Sequence
// ===========================================================================

task automatic reset_model();
  foreach (lines[index]) lines[index] = '{default: 0};
  foreach (snoop_entry_bad[index]) snoop_entry_bad[index] = 0;
  foreach (threads[t]) threads[t] = '{default: 0};
  prev_abort_valid = '0;
  prev_txs_valid = '0;
  prev_store_empty = '1;
  prev_token_grant = 0;
  prev_lookup_valid = '0;
  prev_victim_accept = 0;
  choice_victim_accept = 0;
  prev_victim_lost = 0;
  choice_victim_lost = 0;
  prev_store_push = 0;
  prev_scrub_line = 0;
  prev_insert_valid = '0;
  expect_capacity = '0;
  expect_parity = '0;
  expect_ecc = '0;
  release_due = '0;
  seal_line = -1;
  check_lookups = 0;
  tag_errors_expected = 0;
endtask

// Each test starts from reset
task automatic reset_dut();
  rst_n = 0;
  clear_inputs();
  store_empty = '1;
  token_ready = 1;
  inject_valid = 0;
  inject = '0;
  sdb_slot = '0;
  scrub_set = '0;
  scrub_way = '0;
  reset_model();
  repeat (3) @(posedge clk);
  #1;
  rst_n = 1;
  tag_events = 0;
  txs_events = 0;
  sig_inserts = 0;
  kills = 0;
  wakes = 0;
  acquired = 0;
endtask

initial begin
  int seed;
  int cycles;
  if (!$value$plusargs("seed=%d", seed)) seed = 11;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  void'($urandom(seed));
  errors = 0;
  checks = 0;
  cycle  = 0;

  reset_dut();
  test_flash();
  reset_dut();
  test_nesting();
  test_overflow_suspended();
  test_suspend();
  test_doomed();
  reset_dut();
  test_priority();
  test_stale();
  test_commit_race();
  reset_dut();
  test_capacity();
  reset_dut();
  test_escalation();
  reset_dut();
  test_window_edge();
  reset_dut();
  test_state_parity();
  reset_dut();
  test_invalidate_insert();
  reset_dut();
  test_insert_after_flash();
  reset_dut();
  test_valid_flip();
  reset_dut();
  test_failing_word();
  reset_dut();
  test_lookup();
  reset_dut();
  test_victim();
  reset_dut();
  test_victim_meet();
  reset_dut();
  test_tag_repair();
  reset_dut();
  test_victim_bad_entry();
  reset_dut();
  test_random(cycles);
  reset_dut();
  test_valid_upset();

  $display("txs_abt: seed %0d, %0d cycles, %0d checks", seed, cycle, checks);
  $display("txs_abt: %0d commits, %0d escalations, %0d windows opened", count_commits,
           count_escalated, count_held);
  for (int cause = 1; cause < 10; cause++) begin
    $display("txs_abt: %0d aborts with %s", count_aborts[cause], abort_cause_e'(cause));
  end
  if (errors != 0) begin
    $display("FAIL unit-txs-abt (%0d errors)", errors);
    $fatal(1);
  end
  $display("PASS unit-txs-abt");
  $finish;
end
