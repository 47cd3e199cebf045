// =============================================================================
// tb_miss_table.sv : stv_req_miss_table against a model of waiting loads
// =============================================================================

module tb_miss_table;
  import stv_pkg::*;

  localparam int unsigned Entries = 4;
  localparam int unsigned Lines = 6;
  localparam int unsigned Rounds = 400;
  localparam int unsigned BurstCycles = 60;
  localparam int unsigned DrainCycles = 400;
  localparam int unsigned LoadIds = 1 << LoadIdBits;

  logic             clk;
  logic             rst_n;
  logic       [1:0] miss;
  logic       [1:0] done;
  thread_t    [1:0] thread;
  load_id_t   [1:0] id;
  line_addr_t [1:0] line;
  logic       [1:0] wait_answer;
  logic       [1:0] refused;
  logic       [1:0] request;
  thread_t    [1:0] request_thread;
  line_addr_t [1:0] request_line;
  thread_t          query_thread;
  line_addr_t       query_line;
  logic             query_hit;
  logic             released;

  stv_req_miss_table #(
      .Entries(Entries)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .miss_i          (miss),
      .done_i          (done),
      .thread_i        (thread),
      .id_i            (id),
      .line_i          (line),
      .wait_i          (wait_answer),
      .refused_i       (refused),
      .request_i       (request),
      .request_thread_i(request_thread),
      .request_line_i  (request_line),
      .query_thread_i  (query_thread),
      .query_line_i    (query_line),
      .query_hit_o     (query_hit),
      .released_o      (released)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Model
  // ===========================================================================

  // Line of every counted load by thread and id, and the lines in use
  int          waiting        [Threads] [LoadIds];
  line_addr_t  line_set       [  Lines];
  int          errors;
  int unsigned counted;
  int unsigned paired_wakes;
  int unsigned wake_with_miss;
  logic        release_due;
  int unsigned waits_counted;
  int unsigned waits_refused;

  // Query of the previous cycle, answered in this one, and whether a miss
  // request of that cycle named its thread and line
  thread_t     asked_thread;
  line_addr_t  asked_line;
  logic        asked_request;
  logic        asked_valid;

  function automatic int pending(thread_t t, line_addr_t l);
    int n = 0;
    for (int i = 0; i < LoadIds; i++) begin
      if (waiting[t][i] >= 0 && line_set[waiting[t][i]] == l) n++;
    end
    return n;
  endfunction

  function automatic int pending_all();
    int n = 0;
    for (int t = 0; t < Threads; t++) begin
      for (int i = 0; i < LoadIds; i++) begin
        if (waiting[t][i] >= 0) n++;
      end
    end
    return n;
  endfunction

  task automatic fail(string what);
    if (errors < 10) $display("ERROR: time %0t %s", $time, what);
    errors++;
  endtask

  // The answer to the query of the previous cycle must hold the store while
  // a load of its thread and line waits, or a miss of them waits for the
  // MSHR's answer, and the wake of the last load must release the table in
  // the next cycle
  task automatic check_query();
    if (release_due && !released) begin
      fail("no release after the last load of a line was woken");
    end
    if (asked_valid && (pending(
            asked_thread, asked_line
        ) != 0 || asked_request) && !query_hit) begin
      fail($sformatf(
           "thread %0d line 0x%0h has %0d loads waiting (request %0d) but no hit",
           asked_thread,
           asked_line,
           pending(
               asked_thread, asked_line
           ),
           asked_request
           ));
    end
  endtask

  // A miss request of the previous cycle is answered on its port in this
  // one: taken, and counted with a free id of its thread, or refused
  task automatic answer(int p, int other_thread, int other_id);
    int t;
    int i;
    int start;
    t = int'(request_thread[p]);
    miss[p] = 1'b0;
    done[p] = 1'b0;
    thread[p] = request_thread[p];
    line[p] = request_line[p];
    wait_answer[p] = 1'b1;
    refused[p] = 1'b1;
    start = $urandom() % LoadIds;
    if (($urandom() % 4) != 0) begin
      for (int k = 0; k < LoadIds; k++) begin
        i = (start + k) % LoadIds;
        if (waiting[t][i] < 0 && !(t == other_thread && i == other_id)) begin
          miss[p] = 1'b1;
          id[p] = load_id_t'(i);
          refused[p] = 1'b0;
          return;
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // One port's event of the cycle. A miss takes a free id of its thread, and
  // a wake picks a waiting load that the other port has not taken.
  task automatic pick(int p, bit allow_miss, int other_thread, int other_id);
    int t;
    int i;
    int start;
    miss[p] = 1'b0;
    done[p] = 1'b0;
    t = $urandom() % Threads;
    start = $urandom() % LoadIds;
    if (allow_miss && ($urandom() % 2) == 0) begin
      for (int k = 0; k < LoadIds; k++) begin
        i = (start + k) % LoadIds;
        if (waiting[t][i] < 0 && !(t == other_thread && i == other_id)) begin
          miss[p] = 1'b1;
          thread[p] = thread_t'(t);
          id[p] = load_id_t'(i);
          // The second port often takes the first one's line
          if (p == 1 && miss[0] && ($urandom() % 2) == 0) begin
            line[p] = line[0];
          end else begin
            line[p] = line_set[$urandom()%Lines];
          end
          return;
        end
      end
    end
    if (($urandom() % 3) != 0) begin
      for (int k = 0; k < LoadIds; k++) begin
        i = (start + k) % LoadIds;
        if (waiting[t][i] >= 0 && !(t == other_thread && i == other_id)) begin
          done[p] = 1'b1;
          thread[p] = thread_t'(t);
          id[p] = load_id_t'(i);
          line[p] = line_set[waiting[t][i]];
          return;
        end
      end
    end
  endtask

  function automatic int line_index(line_addr_t l);
    for (int k = 0; k < Lines; k++) begin
      if (line_set[k] == l) return k;
    end
    return -1;
  endfunction

  initial begin
    errors = 0;
    counted = 0;
    paired_wakes = 0;
    wake_with_miss = 0;
    release_due = 1'b0;
    waits_counted = 0;
    waits_refused = 0;
    asked_valid = 1'b0;
    asked_request = 1'b0;
    asked_thread = '0;
    asked_line = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int i = 0; i < LoadIds; i++) waiting[t][i] = -1;
    end
    for (int k = 0; k < Lines; k++)
    line_set[k] = line_addr_t'(38'h0E20_5480 >> 6) + line_addr_t'(k * 3);
    rst_n = 1'b1;
    miss = '0;
    done = '0;
    thread = '0;
    id = '0;
    line = '0;
    wait_answer = '0;
    refused = '0;
    request = '0;
    request_thread = '0;
    request_line = '0;
    query_thread = '0;
    query_line = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < Rounds; round++) begin
      // Misses and wakes of up to two loads a cycle, then wakes alone until
      // every load has been woken
      for (int cycle = 0; cycle < BurstCycles + DrainCycles; cycle++) begin
        @(negedge clk);
        #1;
        check_query();

        wait_answer = '0;
        refused = '0;
        if (request[0]) begin
          answer(0, -1, -1);
        end else begin
          pick(0, cycle < BurstCycles, -1, -1);
        end
        if (request[1]) begin
          answer(1, miss[0] || done[0] ? int'(thread[0]) : -1,
                 miss[0] || done[0] ? int'(id[0]) : -1);
        end else begin
          pick(1, cycle < BurstCycles, miss[0] || done[0] ? int'(thread[0]) : -1,
               miss[0] || done[0] ? int'(id[0]) : -1);
        end
        if (miss[0] && miss[1] && thread[0] == thread[1] && id[0] == id[1]) miss[1] = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (wait_answer[p] && miss[p]) waits_counted++;
          if (wait_answer[p] && !miss[p]) waits_refused++;
          request[p] = cycle < BurstCycles && ($urandom() % 4) == 0;
          request_thread[p] = thread_t'($urandom() % Threads);
          request_line[p] = line_set[$urandom()%Lines];
        end
        query_thread = thread_t'($urandom() % Threads);
        query_line   = line_set[$urandom()%Lines];
        // The query often names the line of a request of the same cycle
        if (request[0] && ($urandom() % 2) == 0) begin
          query_thread = request_thread[0];
          query_line   = request_line[0];
        end
        asked_valid = 1'b1;
        asked_thread = query_thread;
        asked_line = query_line;
        asked_request = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (request[p] && request_thread[p] == query_thread && request_line[p] == query_line) begin
            asked_request = 1'b1;
          end
        end

        if (done[0] && done[1] && thread[0] == thread[1] && line[0] == line[1]) paired_wakes++;
        if ((done[0] && miss[1] || done[1] && miss[0]) && thread[0] == thread[1]
            && line[0] == line[1]) begin
          wake_with_miss++;
        end
        for (int p = 0; p < 2; p++) begin
          if (miss[p]) begin
            waiting[thread[p]][id[p]] = line_index(line[p]);
            counted++;
          end
          if (done[p]) waiting[thread[p]][id[p]] = -1;
        end
        release_due = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (done[p] && pending(thread[p], line[p]) == 0) release_due = 1'b1;
        end
        if (cycle >= BurstCycles && pending_all() == 0) break;
      end

      // Every load has been woken, so nothing may hold a store
      @(negedge clk);
      #1;
      check_query();
      release_due = 1'b0;
      miss = '0;
      done = '0;
      wait_answer = '0;
      refused = '0;
      request = '0;
      asked_valid = 1'b0;
      repeat (3) @(negedge clk);
      for (int t = 0; t < Threads; t++) begin
        for (int k = 0; k < Lines; k++) begin
          query_thread = thread_t'(t);
          query_line   = line_set[k];
          @(negedge clk);
          #1;
          if (query_hit) begin
            fail($sformatf(
                 "round %0d: thread %0d line 0x%0h still held with no load waiting",
                 round,
                 t,
                 line_set[k]
                 ));
          end
        end
      end
    end

    $display("miss table: %0d loads counted, %0d paired wakes, %0d wakes beside a miss", counted,
             paired_wakes, wake_with_miss);
    $display("miss table: %0d answered misses counted, %0d refused", waits_counted, waits_refused);
    if (paired_wakes == 0 || wake_with_miss == 0) begin
      fail("the paired wake or the wake beside a miss was never reached");
    end
    if (waits_counted == 0 || waits_refused == 0) begin
      fail("a counted or a refused miss answer was never reached");
    end
    if (errors != 0) begin
      $display("FAIL unit-miss-table (%0d errors)", errors);
      $fatal(1);
    end
    $display("PASS unit-miss-table");
    $finish;
  end

endmodule
