// =============================================================================
// tb_mshr.sv : Miss unit with writeback buffer and fabric port
// =============================================================================

// The testbench reads only the outputs that it checks, and it indexes its
// four-set model with seven-bit set numbers whose upper bits are zero.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off WIDTHTRUNC
// verilator lint_off WIDTHEXPAND

module tb_mshr;

  import stv_pkg::*;

  localparam stv_cfg_t Cfg = StvDefaultCfg;
  localparam int unsigned Sets = Cfg.Sets;
  localparam int unsigned Ways = Cfg.Ways;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned PoolSets = 4;
  localparam int unsigned PoolTags = 12;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned BackoffCycles = 32;
  // Bound from plan to request for a miss that finds a free MSHR
  localparam int unsigned RestMissCycles = 24;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  `include "tb_mshr_base.svh"

  string test_name;
  int    seed;
  int    cycles;

  // Per-mille probabilities of the random stimulus
  int    p_load;
  int    p_store;
  int    p_hit_write;
  int    p_retry;
  int    p_drop;
  int    p_flash;
  int    p_ready;
  int    p_credit;
  int    home_latency;
  int    timeout;
  bit    stimulus_on;

  function automatic bit chance(int per_mille);
    return int'($urandom_range(999)) < per_mille;
  endfunction

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic            [            2:0] miss_valid;
  miss_req_t       [            2:0] miss;
  logic            [            2:0] miss_accept;
  lookup_rsp_t     [            2:0] lookup_rsp;
  vb_lookup_rsp_t  [            2:0] vb_lookup_rsp;
  logic            [            1:0] wake_valid;
  load_wake_t      [            1:0] wake;
  logic            [            1:0] wake_ready;
  logic                              store_wake;
  logic                              line_wake_valid;
  line_addr_t                        line_wake_addr;
  logic                              copy_valid;
  copy_req_t                         copy;
  logic                              copy_ready;
  line_lock_t      [  LockSlots-1:0] mshr_lock;
  set_lock_t       [  LockSlots-1:0] snp_set_lock;
  logic                              victim_valid;
  victim_req_t                       victim;
  logic                              victim_ready;
  logic                              victim_rsp_valid;
  victim_rsp_t                       victim_rsp;
  logic                              update_valid;
  line_update_t                      update;
  logic            [UpdatePorts-1:0] update_all_valid;
  line_update_t    [UpdatePorts-1:0] update_all;
  logic                              line_rd_valid;
  line_read_req_t                    line_rd;
  logic                              line_rd_ready;
  logic                              line_rd_rsp_valid;
  line_read_rsp_t                    line_rd_rsp;
  logic                              line_wr_valid;
  line_write_req_t                   line_wr;
  logic                              line_wr_ready;
  logic                              line_wr_done;
  logic            [            1:0] wb_alloc_valid;
  wb_alloc_t       [            1:0] wb_alloc;
  logic            [            1:0] wb_alloc_ready;
  line_addr_t      [SearchPorts-1:0] search_addr;
  line_addr_t                        search_poll_addr;
  logic            [SearchPorts-1:0] wb_search_hit;
  logic            [SearchPorts-1:0] wb_buffer_hit;
  logic                              sig_insert_valid;
  sig_insert_t                       sig_insert;
  logic                              vb_insert_valid;
  vb_insert_t                        vb_insert;
  logic                              vb_insert_ready;
  logic                              vb_read_valid;
  line_addr_t                        vb_read_addr;
  thread_t                           vb_read_owner;
  logic                              vb_read_ready;
  logic                              vb_read_rsp_valid;
  line_read_rsp_t                    vb_read_rsp;
  logic                              mshr_req_valid;
  fab_req_t                          mshr_req;
  logic                              mshr_req_ready;
  logic                              mshr_rsp_valid;
  fab_rsp_t                          mshr_rsp;
  logic                              mshr_rdat_valid;
  fab_rdat_t                         mshr_rdat;
  logic                              fatal_valid;
  fab_id_t                           fatal_id;
  logic            [   FabIdToken:0] id_busy;
  thread_state_t   [    Threads-1:0] thread_state;
  flash_t                            flash;
  logic                              abort_valid;
  abort_req_t                        abort_req;

  logic                              wb_req_valid;
  fab_req_t                          wb_req;
  logic                              wb_req_ready;
  logic                              wb_wdat_valid;
  fab_wdat_t                         wb_wdat;
  logic                              wb_wdat_ready;
  logic                              wb_comp_valid;
  fab_id_t                           wb_comp_id;
  logic                              wb_err_valid;
  err_event_t                        wb_err;
  logic                              snp_read_rsp_valid;
  wb_search_rsp_t                    snp_read_rsp;
  logic                              snp_lookup_hit;
  logic                              snp_lookup_valid;
  line_addr_t                        snp_lookup_addr;
  logic                              snp_read_valid;
  line_addr_t                        snp_read_addr;
  logic                              sdat_valid;
  fab_wdat_t                         sdat;
  logic                              token_valid;
  logic                              token_release;
  logic                              srsp_valid;
  fab_srsp_t                         srsp;
  logic                              fab_srsp_credit;

  logic                              fab_reset;
  logic                              fab_req_valid;
  fab_req_t                          fab_req;
  logic                              fab_req_credit;
  logic                              fab_wdat_valid;
  fab_wdat_t                         fab_wdat;
  logic                              fab_wdat_credit;
  logic                              fab_srsp_valid;
  fab_srsp_t                         fab_srsp;
  logic                              fab_snp_credit;
  logic                              fab_rsp_valid;
  fab_rsp_t                          fab_rsp;
  logic                              fab_rdat_valid;
  fab_rdat_t                         fab_rdat;
  logic                              token_ready;
  logic                              token_grant;
  logic                              token_release_done;
  logic                              snp_valid;
  fab_snp_t                          snp;
  logic                              srsp_ready;
  logic                              sdat_ready;
  logic                              fab_err_valid;
  err_event_t                        fab_err;
  ras_ctrl_t                         ras_ctrl;

  stv_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .miss_valid_i       (miss_valid),
      .miss_i             (miss),
      .miss_accept_o      (miss_accept),
      .lookup_rsp_i       (lookup_rsp),
      .vb_lookup_rsp_i    (vb_lookup_rsp),
      .wake_valid_o       (wake_valid),
      .wake_o             (wake),
      .wake_ready_i       (wake_ready),
      .store_wake_o       (store_wake),
      .line_wake_valid_o  (line_wake_valid),
      .line_wake_addr_o   (line_wake_addr),
      .copy_valid_i       (copy_valid),
      .copy_i             (copy),
      .copy_ready_o       (copy_ready),
      .copy_live_i        (1'b0),
      .copy_done_o        (),
      .copy_keep_i        ('0),
      .lock_o             (mshr_lock),
      .snp_set_lock_i     (snp_set_lock),
      .victim_valid_o     (victim_valid),
      .victim_o           (victim),
      .victim_ready_i     (victim_ready),
      .victim_rsp_valid_i (victim_rsp_valid),
      .victim_rsp_i       (victim_rsp),
      .flush_valid_i      (1'b0),
      .flush_set_i        ('0),
      .flush_way_i        ('0),
      .update_valid_o     (update_valid),
      .update_o           (update),
      .update_all_valid_i (update_all_valid),
      .update_all_i       (update_all),
      .line_rd_valid_o    (line_rd_valid),
      .line_rd_o          (line_rd),
      .line_rd_ready_i    (line_rd_ready),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp),
      .line_wr_valid_o    (line_wr_valid),
      .line_wr_o          (line_wr),
      .line_wr_ready_i    (line_wr_ready),
      .line_wr_done_i     (line_wr_done),
      .wb_alloc_valid_o   (wb_alloc_valid[0]),
      .wb_alloc_o         (wb_alloc[0]),
      .wb_alloc_ready_i   (wb_alloc_ready[0]),
      .search_poll_addr_o (search_poll_addr),
      .search_hit_i       (wb_search_hit),
      .search_owner_i     ('0),
      .sig_insert_valid_o (sig_insert_valid),
      .sig_insert_o       (sig_insert),
      .vb_insert_valid_o  (vb_insert_valid),
      .vb_insert_o        (vb_insert),
      .vb_insert_ready_i  (vb_insert_ready),
      .vb_read_valid_o    (vb_read_valid),
      .vb_read_addr_o     (vb_read_addr),
      .vb_read_owner_o    (vb_read_owner),
      .vb_read_ready_i    (vb_read_ready),
      .vb_read_rsp_valid_i(vb_read_rsp_valid),
      .vb_read_rsp_i      (vb_read_rsp),
      .fab_req_valid_o    (mshr_req_valid),
      .fab_req_o          (mshr_req),
      .fab_req_ready_i    (mshr_req_ready),
      .fab_rsp_valid_i    (mshr_rsp_valid),
      .fab_rsp_i          (mshr_rsp),
      .fab_rdat_valid_i   (mshr_rdat_valid),
      .fab_rdat_i         (mshr_rdat),
      .fab_fatal_valid_i  (fatal_valid),
      .fab_fatal_id_i     (fatal_id),
      .fab_id_busy_i      (id_busy),
      .thread_state_i     (thread_state),
      .flash_i            (flash),
      .abort_valid_o      (abort_valid),
      .abort_o            (abort_req)
  );

  stv_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_valid_i       (wb_alloc_valid),
      .alloc_i             (wb_alloc),
      .alloc_ready_o       (wb_alloc_ready),
      .copy_owner_i        ('0),
      .search_addr_i       (search_addr),
      .search_hit_o        (wb_buffer_hit),
      .snp_lookup_valid_i  (snp_lookup_valid),
      .snp_lookup_addr_i   (snp_lookup_addr),
      .snp_lookup_hit_o    (snp_lookup_hit),
      .snp_lookup_busy_o   (),
      .snp_read_valid_i    (snp_read_valid),
      .snp_read_addr_i     (snp_read_addr),
      .snp_read_rsp_valid_o(snp_read_rsp_valid),
      .snp_read_rsp_o      (snp_read_rsp),
      .fab_req_valid_o     (wb_req_valid),
      .fab_req_o           (wb_req),
      .fab_req_ready_i     (wb_req_ready),
      .fab_wdat_valid_o    (wb_wdat_valid),
      .fab_wdat_o          (wb_wdat),
      .fab_wdat_ready_i    (wb_wdat_ready),
      .fab_comp_valid_i    (wb_comp_valid),
      .fab_comp_id_i       (wb_comp_id),
      .fab_fatal_valid_i   (fatal_valid),
      .fab_fatal_id_i      (fatal_id),
      .update_all_valid_i  (update_all_valid),
      .update_all_i        (update_all),
      .flash_i             (flash),
      .err_valid_o         (wb_err_valid),
      .err_o               (wb_err)
  );

  stv_fab #(
      .Cfg(Cfg)
  ) u_fab (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .flash_i             (flash),
      .fab_reset_o         (fab_reset),
      .fab_req_valid_o     (fab_req_valid),
      .fab_req_o           (fab_req),
      .fab_req_credit_i    (fab_req_credit),
      .fab_wdat_valid_o    (fab_wdat_valid),
      .fab_wdat_o          (fab_wdat),
      .fab_wdat_credit_i   (fab_wdat_credit),
      .fab_srsp_valid_o    (fab_srsp_valid),
      .fab_srsp_o          (fab_srsp),
      .fab_srsp_credit_i   (fab_srsp_credit),
      .fab_snp_valid_i     (1'b0),
      .fab_snp_i           ('0),
      .fab_snp_credit_o    (fab_snp_credit),
      .fab_rsp_valid_i     (fab_rsp_valid),
      .fab_rsp_i           (fab_rsp),
      .fab_rdat_valid_i    (fab_rdat_valid),
      .fab_rdat_i          (fab_rdat),
      .mshr_req_valid_i    (mshr_req_valid),
      .mshr_req_i          (mshr_req),
      .mshr_req_ready_o    (mshr_req_ready),
      .mshr_rsp_valid_o    (mshr_rsp_valid),
      .mshr_rsp_o          (mshr_rsp),
      .mshr_rdat_valid_o   (mshr_rdat_valid),
      .mshr_rdat_o         (mshr_rdat),
      .wb_req_valid_i      (wb_req_valid),
      .wb_req_i            (wb_req),
      .wb_req_ready_o      (wb_req_ready),
      .wb_wdat_valid_i     (wb_wdat_valid),
      .wb_wdat_i           (wb_wdat),
      .wb_wdat_ready_o     (wb_wdat_ready),
      .wb_comp_valid_o     (wb_comp_valid),
      .wb_comp_id_o        (wb_comp_id),
      .token_valid_i       (token_valid),
      .token_release_i     (token_release),
      .token_ready_o       (token_ready),
      .token_grant_o       (token_grant),
      .token_release_done_o(token_release_done),
      .snp_valid_o         (snp_valid),
      .snp_o               (snp),
      .snp_credit_return_i (1'b0),
      .srsp_valid_i        (srsp_valid),
      .srsp_i              (srsp),
      .srsp_ready_o        (srsp_ready),
      .sdat_valid_i        (sdat_valid),
      .sdat_i              (sdat),
      .sdat_ready_o        (sdat_ready),
      .fatal_valid_o       (fatal_valid),
      .fatal_id_o          (fatal_id),
      .id_busy_o           (id_busy),
      .ras_ctrl_i          (ras_ctrl),
      .err_valid_o         (fab_err_valid),
      .err_o               (fab_err)
  );

  // Victim-buffer drains offered by a directed check
  logic      drain_valid;
  wb_alloc_t drain_alloc;
  wb_alloc_t drain_queue [$];

  assign wb_alloc_valid[1] = drain_valid;
  assign wb_alloc[1]       = drain_alloc;

  // Miss lines searched in the cycle of the miss, as stv_top wires them
  always_comb begin
    for (int unsigned port = 0; port < 3; port++) begin
      search_addr[port] = miss[port].addr[PaddrBits-1:OffsetBits];
    end
    search_addr[SearchPoll] = search_poll_addr;
  end

  // Writebacks held open by a directed check, answered from flops in the
  // next cycle like the writeback buffer
  logic       [            1:0] wb_hold_valid;
  line_addr_t [            1:0] wb_hold_line;
  logic       [SearchPorts-1:0] wb_hold_hit_q;

  initial begin
    wb_hold_valid = '0;
    wb_hold_line  = '0;
  end

  always_ff @(posedge clk) begin
    for (int unsigned search = 0; search < SearchPorts; search++) begin
      wb_hold_hit_q[search] <= 1'b0;
      for (int unsigned hold = 0; hold < 2; hold++) begin
        if (wb_hold_valid[hold] && wb_hold_line[hold] == search_addr[search]) begin
          wb_hold_hit_q[search] <= 1'b1;
        end
      end
    end
  end

  assign wb_search_hit = wb_buffer_hit | wb_hold_hit_q;

  // ===========================================================================
  // Reference state
  // ===========================================================================

  // Cache lines as the tag, state and data arrays hold them
  typedef struct {
    bit               valid;
    bit               dirty;
    bit               excl;
    bit [Threads-1:0] rd;
    bit [Threads-1:0] wr;
    line_addr_t       addr;
    line_data_t       data;
    bit               read_out;
  } cache_line_t;

  // Only the pool's sets are modelled
  cache_line_t cache[PoolSets][Ways];

  // Memory behind the home node
  line_data_t mem[line_addr_t];

  function automatic line_data_t mem_get(line_addr_t addr);
    line_data_t data;
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    for (int unsigned word = 0; word < LineWords; word++) begin
      data[word*64+:64] = {addr[31:0], 24'(word), 8'hA5} ^ {32'h9E37_79B9, 32'(addr[37:32])};
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int unsigned word = 0; word < LineWords * 2; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic int find_way(line_addr_t addr);
    int unsigned set = int'(addr[1:0]);
    for (int unsigned way = 0; way < Ways; way++) begin
      if (cache[set][way].valid && cache[set][way].addr == addr) begin
        return int'(way);
      end
    end
    return -1;
  endfunction

  function automatic line_addr_t pool_line(int unsigned pick);
    line_addr_t addr;
    addr = '0;
    addr[SetBits-1:0] = SetBits'(pick % PoolSets);
    addr[SetBits+:16] = 16'(pick / PoolSets + 1);
    return addr;
  endfunction

  function automatic bit locked(line_addr_t addr);
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if (mshr_lock[slot].valid && mshr_lock[slot].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Loads waiting for a wake
  typedef struct {
    line_addr_t   line;
    logic [5:0]   offset;
    access_size_e size;
    logic         port;
    logic         tracked;
    seq_t         seq;
    int           accepted;
    bit           error;
    bit           cached;
    int           last_install;
    bit           rolled;
  } pending_load_t;

  pending_load_t loads          [int];
  int            loads_accepted;
  int            loads_woken;

  // Stores parked on a miss
  typedef struct {
    thread_t    thread;
    line_addr_t line;
    bit         tracked;
    seq_t       seq;
  } parked_store_t;

  parked_store_t parked      [$];
  int            stores_done;

  // Victim buffer entries and clean copies
  typedef struct {
    thread_t    owner;
    line_data_t data;
    bit         committed;
    int         drain;
    bit         rolled;
  } vb_entry_t;

  vb_entry_t                   vb              [line_addr_t];
  vb_entry_t                   swap            [line_addr_t];
  // Victim buffer inserts whose L1 line has not been replaced yet
  line_data_t                  vb_taken        [line_addr_t];
  bit                          copy_pending;
  bit                          copy_busy;
  copy_req_t                   copy_next;
  int                          copies_started;
  int                          copies_done;
  int                          swaps_done;
  int                          ecc_aborts;
  int                          vb_read_due;
  line_addr_t                  vb_read_line;
  bit                          vb_read_pending;
  int                          p_tracked_store;
  int                          p_poison;

  // Transactions of the two threads
  thread_state_t [Threads-1:0] ts;
  int                          install_cycle   [line_addr_t];

  // Home node
  typedef struct {
    int          due;
    bit          data;
    fab_rsp_op_e op;
    fab_id_t     id;
    logic        gen;
    logic        excl;
    logic        beat;
    line_addr_t  addr;
    line_mask_t  poison;
  } answer_t;

  answer_t          answers                [          $];
  int               line_busy              [line_addr_t];
  int               wb_open                [line_addr_t];
  fab_req_t         last_req               [int];
  int               first_sent             [line_addr_t];
  int               retry_at               [int];
  int               req_credits;
  int               wdat_credits;
  line_addr_t       wb_expect_addr         [int];
  wb_kind_e         wb_expect_kind         [int];
  int               wb_beats               [int];
  line_data_t       wb_data                [int];
  int               requests_sent;
  int               retries_sent;
  int               upgrades_sent;
  int               writebacks;
  int               evictions_dirty;
  int               evictions_written;
  int               drops_left;
  int               fatal_seen;
  int               fabric_aborts;
  int               resends_seen;
  int               p_excl;
  int               install_busy_cycles;
  int               install_overlap_cycles;
  int               p_victim_drop;
  int               state_cycles           [         16];
  int               line_latency;
  int               installs_done;

  // Snoop side of the writeback buffer and snoop data on WDAT
  line_data_t       wb_live                [line_addr_t];
  bit               wb_super               [line_addr_t];
  bit         [1:0] wb_spec                [line_addr_t];
  bit               snoop_read_super;
  bit               snoop_lookup_pending;
  bit               snoop_lookup_expect;
  bit               snoop_lookup_maybe;
  bit               snoop_read_pending;
  line_addr_t       snoop_read_line;
  bit               snoop_read_known;
  line_data_t       snoop_read_data;
  int               sdat_beat;
  int               sdat_id;
  bit               sdat_taken;
  fab_wdat_t        sdat_taken_beat;
  int               snoop_lookups;
  int               snoop_reads;
  int               snoop_beats;
  int               snoop_set_hold;
  int               snoop_set;
  set_lock_t        snoop_set_lock_last;
  line_mask_t       fill_poison            [line_addr_t];
  int               p_fill_poison;

  // Escalation token requests and snoop responses
  typedef enum int {
    TOKEN_IDLE,
    TOKEN_ASK,
    TOKEN_WAIT,
    TOKEN_HELD,
    TOKEN_RELEASE,
    TOKEN_RELEASE_WAIT
  } token_step_e;

  token_step_e token_step;
  int          token_hold;
  int          tokens_granted;
  int          tokens_released;
  int          srsp_credits;
  int          srsp_pending;
  int          srsp_sent;
  bit          srsp_taken;
  fab_srsp_t   srsp_taken_rsp;
  snoop_id_t   srsp_id;
  int          credit_hold;
  int          snoop_credits;
  int          reset_release;
  bit          granted         [line_addr_t];
  bit          dataless_grant  [line_addr_t];
  int          dropped         [line_addr_t];
  bit          wb_allocated    [line_addr_t];
  bit          fab_rdat_busy;

  // Knobs of directed checks: answers of one line held back, a preferred
  // victim line, and counts of line updates and RD_UNIQUE requests
  bit          hold_answers;
  line_addr_t  held_line;
  bit          comp_held       [line_addr_t];
  bit          prefer_victim;
  line_addr_t  victim_line;
  int          updates_seen;
  int          uniques_sent;
  int          acks_seen;

  // ===========================================================================
  // Stimulus and checks, one pass per cycle
  // ===========================================================================

  typedef struct {
    bit        valid;
    miss_req_t req;
    int        way;
  } plan_t;

  // A plan is made from the state after cycle c, looked up in c+1 (locks and
  // the hit way) and presented as a miss in c+2
  plan_t plan_next[3];
  plan_t plan_stage[3];
  plan_t plan[3];
  // The miss of the previous cycle, and the one that the accept answers
  plan_t plan_prev[3];
  logic      [2:0] miss_valid_prev;
  miss_req_t [2:0] miss_prev;
  plan_t plan_answered[3];
  logic      [2:0] miss_valid_answered;
  miss_req_t [2:0] miss_answered;
  int    victim_rsp_due;
  int    victim_accept_cycle;
  victim_rsp_t victim_rsp_next;
  int unsigned victim_rsp_set;
  int    line_rd_due;
  line_read_req_t line_rd_req;
  int    line_wr_due;
  line_write_req_t line_wr_req;
  // Line writes not yet installed, by set and way
  line_write_req_t line_writes[int unsigned];
  bit    line_wr_pending;
  bit    line_rd_pending;
  int    load_id_next[Threads];
  int    directed_step;

  // Writeback COMPs of the lines in comp_held wait until a check frees them
  function automatic bit wb_comp_held(answer_t answer);
    return int'(answer.id) >= FabIdWbBase && int'(answer.id) < FabIdWbBase + Cfg.WbEntries &&
        comp_held.exists(answer.addr);
  endfunction

  function automatic void drive_cycle();
    // Pipes: misses planned in the previous cycle
    for (int unsigned p = 0; p < 3; p++) begin
      miss_valid[p] = plan[p].valid;
      miss[p]       = plan[p].req;
    end

    wake_ready[0] = chance(p_ready);
    wake_ready[1] = chance(p_ready);
    copy_valid    = copy_pending && !copy_busy;
    copy          = copy_next;
    // A snoop holds one set now and then. The MSHR unit honours the lock from
    // the cycle after it is raised.
    snoop_set_lock_last = snp_set_lock[0];
    snp_set_lock  = '0;
    if (snoop_set_hold > 0) begin
      snoop_set_hold--;
      snp_set_lock[0].valid = 1'b1;
      snp_set_lock[0].set   = set_t'(snoop_set);
    end else if (stimulus_on && chance(20)) begin
      snoop_set_hold = 2 + int'($urandom_range(6));
      snoop_set      = int'($urandom_range(PoolSets - 1));
    end

    // Tag array
    // One request in flight, answered two cycles after it was taken
    victim_ready     = chance(p_ready) && victim_accept_cycle != cycle - 1;
    victim_rsp_valid = victim_rsp_due == cycle;
    victim_rsp       = victim_rsp_next;
    // The answer shows every update up to the edge that ended the request cycle
    if (victim_rsp_valid) begin
      int unsigned set = victim_rsp_set;
      int unsigned way = int'(victim_rsp_next.way);
      victim_rsp.state.valid = cache[set][way].valid;
      victim_rsp.state.dirty = cache[set][way].dirty;
      victim_rsp.state.excl  = cache[set][way].excl;
      victim_rsp.state.rd    = cache[set][way].rd;
      victim_rsp.state.wr    = cache[set][way].wr;
      victim_rsp.addr        = cache[set][way].addr;
    end

    // Data array
    line_rd_ready     = !line_rd_pending && chance(p_ready);
    line_rd_rsp_valid = line_rd_pending && line_rd_due == cycle;
    line_rd_rsp       = '0;
    if (line_rd_rsp_valid) begin
      int way = int'(line_rd_req.way);
      line_rd_rsp.data = cache[line_rd_req.set][way].data;
      if (cache[line_rd_req.set][way].wr != 0 && chance(p_poison)) begin
        line_rd_rsp.poison = 8'h04;
      end
    end
    line_wr_ready     = !line_wr_pending && chance(p_ready);
    line_wr_done      = line_wr_pending && line_wr_due == cycle;

    // Victim buffer
    vb_insert_ready   = vb.size() < Cfg.VictimEntries && chance(p_ready);
    vb_read_ready     = !vb_read_pending && chance(p_ready);
    vb_read_rsp_valid = vb_read_pending && vb_read_due == cycle;
    vb_read_rsp       = '0;
    if (vb_read_rsp_valid) begin
      vb_read_rsp.data = swap.exists(vb_read_line) ? swap[vb_read_line].data : '0;
    end

    // Fabric credits
    // The fabric returns credits only after the reset clean-up
    fab_req_credit  = req_credits < 16 && chance(p_credit) && rst_n && cycle >= credit_hold;
    fab_wdat_credit = wdat_credits < 16 && chance(p_credit) && rst_n && cycle >= credit_hold;

    // Fabric answers due in this cycle, one RSP and one RDAT beat at most
    fab_rsp_valid   = 1'b0;
    fab_rsp         = '0;
    fab_rdat_valid  = 1'b0;
    fab_rdat        = '0;
    foreach (answers[i]) begin
      if (answers[i].due <= cycle && !(hold_answers && answers[i].addr == held_line) &&
          !wb_comp_held(answers[i])) begin
        if (answers[i].data && !fab_rdat_valid) begin
          line_data_t data = mem_get(answers[i].addr);
          fab_rdat_valid     = 1'b1;
          fab_rdat.id        = answers[i].id;
          fab_rdat.gen       = answers[i].gen;
          fab_rdat.exclusive = answers[i].excl;
          fab_rdat.beat      = answers[i].beat;
          fab_rdat.data      = answers[i].beat ? data[511:256] : data[255:0];
          fab_rdat.poison    = answers[i].beat ? answers[i].poison[7:4] : answers[i].poison[3:0];
          dataless_grant.delete(answers[i].addr);
          answers[i].due = -1;
        end else if (!answers[i].data && !fab_rsp_valid) begin
          fab_rsp_valid = 1'b1;
          if (answers[i].op == RSP_RETRY) retry_at[int'(answers[i].id)] = cycle;
          if (answers[i].op == RSP_GRANT_E) dataless_grant[answers[i].addr] = 1'b1;
          fab_rsp.op    = answers[i].op;
          fab_rsp.id    = answers[i].id;
          fab_rsp.gen   = answers[i].gen;
          answers[i].due = -1;
        end
      end
    end
    for (int i = answers.size() - 1; i >= 0; i--) begin
      if (answers[i].due == -1) begin
        answers.delete(i);
      end
    end

    thread_state = ts;

    // Victim-buffer drains
    drain_valid = drain_queue.size() != 0;
    drain_alloc = drain_valid ? drain_queue[0] : '0;

    // Snoop lookups and reads of the writeback buffer at random
    snp_lookup_valid = stimulus_on && chance(100);
    snp_lookup_addr  = pool_line($urandom_range(PoolSets * PoolTags - 1));
    snp_read_valid   = stimulus_on && chance(30);
    snp_read_addr    = pool_line($urandom_range(PoolSets * PoolTags - 1));
    if (snp_read_valid && wb_live.size() != 0 && chance(700)) begin
      int pick = int'($urandom_range(wb_live.size() - 1));
      foreach (wb_live[addr]) begin
        if (pick == 0) snp_read_addr = addr;
        pick--;
      end
    end

    // Token requests of the abort unit
    token_valid   = token_step inside {TOKEN_ASK, TOKEN_RELEASE};
    token_release = token_step == TOKEN_RELEASE;
    if (token_step == TOKEN_IDLE && stimulus_on && chance(5)) token_step = TOKEN_ASK;
    if (token_step == TOKEN_HELD) begin
      token_hold--;
      if (token_hold <= 0) token_step = TOKEN_RELEASE;
    end
    token_valid   = token_step inside {TOKEN_ASK, TOKEN_RELEASE};
    token_release = token_step == TOKEN_RELEASE;

    // Snoop responses
    if (srsp_pending == 0 && stimulus_on && chance(30)) begin
      srsp_pending = 1;
      srsp_id      = snoop_id_t'($urandom_range(63));
    end
    srsp_valid      = srsp_pending != 0;
    srsp            = '0;
    srsp.op         = SRSP_ACK;
    srsp.id         = srsp_id;
    fab_srsp_credit = srsp_credits < 16 && chance(p_credit) && rst_n && cycle >= credit_hold;

    // Snoop data, two beats of one snoop id
    if (sdat_beat == 0 && stimulus_on && chance(20)) begin
      sdat_beat = 1;
      sdat_id   = int'($urandom_range(63));
    end
    sdat_valid = sdat_beat != 0;
    sdat       = '0;
    sdat.snoop = 1'b1;
    sdat.id    = fab_id_t'(sdat_id);
    sdat.beat  = sdat_beat == 2;
    sdat.data  = {8{32'(sdat_id)}};
  endfunction

  // ---------------------------------------------------------------------------
  // Home node: requests, data and completion acknowledgements
  // ---------------------------------------------------------------------------

  function automatic void home_request(fab_req_t req);
    int id = int'(req.id);
    requests_sent++;
    if (req.op != REQ_COMP_ACK && !first_sent.exists(req.addr)) first_sent[req.addr] = cycle;
    unique case (req.op)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE: begin
        if (line_busy.exists(req.addr)) begin
          fail($sformatf("second request for busy line %h", req.addr));
        end
        if (wb_open.exists(req.addr)) begin
          fail($sformatf("read of line %h before its writeback completed", req.addr));
        end
        if (retry_at.exists(id) && !req.resend) begin
          if (cycle - retry_at[id] < BackoffCycles) begin
            fail($sformatf("request of id %0d %0d cycles after RETRY", id, cycle - retry_at[id]));
          end
          if (last_req[id].op != req.op || last_req[id].addr != req.addr) begin
            fail($sformatf("request after RETRY of id %0d changed", id));
          end
          retry_at.delete(id);
        end
        if (req.resend && last_req.exists(id) && last_req[id].gen == req.gen) begin
          fail($sformatf("resend of id %0d kept its generation", id));
        end
        last_req[id] = req;
        if (req.op == REQ_UPGRADE) begin
          upgrades_sent++;
        end
        if (req.op == REQ_RD_UNIQUE && !req.resend) begin
          uniques_sent++;
        end
        if (req.resend) begin
          resends_seen++;
          if (!last_req.exists(
                  id
              ) || last_req[id].addr != req.addr || last_req[id].op != req.op) begin
            fail($sformatf("resend of id %0d differs from its request", id));
          end
        end
        if (drops_left > 0) begin
          drops_left--;
          last_req[id] = req;
          return;
        end
        if (!req.resend && chance(p_retry)) begin
          answer_t answer;
          answer.due  = cycle + 2 + int'($urandom_range(home_latency));
          answer.data = 1'b0;
          answer.op   = RSP_RETRY;
          answer.id   = req.id;
          answer.gen  = req.gen;
          answer.addr = req.addr;
          answers.push_back(answer);
          retry_at[id] = answer.due;
          retries_sent++;
          return;
        end
        line_busy[req.addr] = id;
        if (req.op == REQ_UPGRADE && find_way(req.addr) >= 0) begin
          answer_t answer;
          answer.due  = cycle + 2 + int'($urandom_range(home_latency));
          answer.data = 1'b0;
          answer.op   = RSP_GRANT_E;
          answer.id   = req.id;
          answer.gen  = req.gen;
          answer.addr = req.addr;
          answers.push_back(answer);
        end else begin
          answer_t answer;
          int first = int'($urandom_range(1));
          answer.data = 1'b1;
          answer.id = req.id;
          answer.gen = req.gen;
          answer.addr = req.addr;
          answer.excl = req.op != REQ_RD_SHARED || chance(p_excl);
          answer.poison = chance(p_fill_poison) ? line_mask_t'(1 << $urandom_range(7)) : '0;
          fill_poison[req.addr] = answer.poison;
          answer.op = RSP_COMP;
          answer.due = cycle + 2 + int'($urandom_range(home_latency));
          answer.beat = first[0];
          answers.push_back(answer);
          answer.due  = answer.due + int'($urandom_range(4));
          answer.beat = !first[0];
          answers.push_back(answer);
        end
      end

      REQ_WB_FULL, REQ_WB_KEEP_EXCL, REQ_WB_KEEP_SHARED: begin
        if (wb_expect_addr.exists(id) && !req.resend) begin
          fail($sformatf("writeback id %0d reused before its COMP", id));
        end
        wb_expect_addr[id] = req.addr;
        wb_beats[id]       = 0;
        wb_open[req.addr]  = id;
        writebacks++;
      end

      REQ_TOKEN_ACQ, REQ_TOKEN_REL: begin
        answer_t answer;
        if (req.resend && req.op == REQ_TOKEN_ACQ) fail("TOKEN_ACQ sent again");
        if (id != FabIdToken) fail("token request with another id");
        answer.due = cycle + 2 +
            int'($urandom_range(req.op == REQ_TOKEN_ACQ ? 3 * home_latency : home_latency));
        answer.data = 1'b0;
        answer.op = RSP_COMP;
        answer.id = req.id;
        answer.gen = req.gen;
        answer.addr = '0;
        if (!req.resend) answers.push_back(answer);
      end

      REQ_COMP_ACK: begin
        if (!line_busy.exists(req.addr)) begin
          fail($sformatf("COMP_ACK for line %h that is not busy", req.addr));
        end else if (!granted.exists(req.addr) && find_way(req.addr) >= 0) begin
          fail($sformatf("COMP_ACK for line %h before its install", req.addr));
        end
        line_busy.delete(req.addr);
        granted.delete(req.addr);
        acks_seen++;
      end

      default: fail($sformatf("unexpected request op %0d", req.op));
    endcase
  endfunction

  function automatic void home_data(fab_wdat_t beat);
    int id = int'(beat.id);
    if (beat.snoop) begin
      fail("snoop data without a snoop");
      return;
    end
    if (!wb_expect_addr.exists(id)) begin
      fail($sformatf("data beat for id %0d without a writeback", id));
      return;
    end
    if (int'(beat.beat) != wb_beats[id]) begin
      fail($sformatf("writeback beat %0d out of order for id %0d", beat.beat, id));
    end
    if (beat.beat) begin
      wb_data[id][511:256] = beat.data;
    end else begin
      wb_data[id][255:0] = beat.data;
    end
    wb_beats[id]++;
    if (wb_beats[id] == 2) begin
      answer_t answer;
      mem[wb_expect_addr[id]] = wb_data[id];
      answer.due = cycle + 2 + int'($urandom_range(home_latency));
      answer.data = 1'b0;
      answer.op = RSP_COMP;
      answer.id = beat.id;
      answer.gen = 1'b0;
      answer.addr = wb_expect_addr[id];
      answers.push_back(answer);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs of one cycle, seen after the inputs have settled
  // ---------------------------------------------------------------------------

  line_addr_t debug_line;
  int         debug_from;
  bit         debug_on;

  function automatic void trace_line();
    if (!debug_on) return;
    if (fab_req_valid && fab_req.addr == debug_line)
      $display("%0d REQ op %0d id %0d resend %0d", cycle, fab_req.op, fab_req.id, fab_req.resend);
    if (fab_rdat_valid && u_fab.u_track.addr_q[fab_rdat.id] == debug_line)
      $display(
          "%0d RDAT id %0d beat %0d take %0d", cycle, fab_rdat.id, fab_rdat.beat, mshr_rdat_valid
      );
    if (fab_rsp_valid && u_fab.u_track.addr_q[fab_rsp.id] == debug_line)
      $display("%0d RSP op %0d id %0d", cycle, fab_rsp.op, fab_rsp.id);
    for (int p = 0; p < 3; p++)
    if (miss_valid_answered[p] && miss_answered[p].addr[PaddrBits-1:OffsetBits] == debug_line)
      $display(
          "%0d MISS port %0d thread %0d id %0d store %0d accept %0d",
          cycle - 1,
          p,
          miss_answered[p].thread,
          miss_answered[p].id,
          miss_answered[p].store,
          miss_accept[p]
      );
    for (int p = 0; p < 2; p++)
    if (wake_valid[p] && wake_ready[p] && wake[p].addr[PaddrBits-1:OffsetBits] == debug_line)
      $display("%0d WAKE port %0d thread %0d id %0d", cycle, p, wake[p].thread, wake[p].id);
    if (update_valid && (update.addr == debug_line))
      $display("%0d UPDATE kind %0d way %0d", cycle, update.kind, update.way);
    if (victim_rsp_valid && victim_rsp.addr == debug_line)
      $display(
          "%0d VICTIM way %0d valid %0d rd %b lock %0d",
          cycle,
          victim_rsp.way,
          victim_rsp.state.valid,
          victim_rsp.state.rd,
          locked(
              debug_line
          )
      );
    if (sig_insert_valid && sig_insert.addr == debug_line)
      $display("%0d SIG %b", cycle, sig_insert.thread);
    if (flash != 0) $display("%0d FLASH %b", cycle, flash);
    if (debug_on && cycle > debug_from && cycle < debug_from + 40)
      $display(
          "%0d SEQ state %0d %0d %0d valid %b installed %b rec0 %h rec1 %h upd %0d kind %0d addr %h",
          cycle,
          u_mshr.u_install.u_seq.state_q[0],
          u_mshr.u_install.u_seq.state_q[1],
          u_mshr.u_install.u_seq.state_q[2],
          u_mshr.u_install.valid_q,
          u_mshr.u_install.installed_q,
          u_mshr.u_install.rec_q[0].addr,
          u_mshr.u_install.rec_q[1].addr,
          update_valid,
          update.kind,
          update.addr
      );
    if (debug_on && cycle > debug_from && cycle < debug_from + 40)
      $display(
          "%0d MV valid %0d ready %0d addr %h id %0d kind %0d ready_any %0d bypass %0d idx %0d",
          cycle,
          u_mshr.move_valid,
          u_mshr.move_ready,
          u_mshr.move.addr,
          u_mshr.move.id,
          u_mshr.move.kind,
          u_mshr.u_file.ready_any,
          u_mshr.u_file.move_bypass,
          u_mshr.u_file.move_index
      );
    if (u_mshr.move_valid && u_mshr.move.addr == debug_line)
      $display("%0d MOVE kind %0d id %0d", cycle, u_mshr.move.kind, u_mshr.move.id);
  endfunction

  function automatic void sample_cycle();
    trace_line();
    // Snoop lookup answered one cycle later
    if (snoop_lookup_pending) begin
      if (snp_lookup_hit != snoop_lookup_expect && !snoop_lookup_maybe) begin
        fail($sformatf(
             "writeback snoop lookup hit %0d, expected %0d", snp_lookup_hit, snoop_lookup_expect));
      end
      snoop_lookups++;
    end
    snoop_lookup_pending = snp_lookup_valid;
    snoop_lookup_expect  = wb_live.exists(snp_lookup_addr) && !wb_super.exists(snp_lookup_addr);
    snoop_lookup_maybe   = (wb_alloc_valid[0] && wb_alloc[0].addr == snp_lookup_addr);

    if (snoop_read_pending) begin
      if (!snp_read_rsp_valid) fail("no answer to a writeback snoop read");
      if (snoop_read_known && (!snp_read_rsp.hit || snp_read_rsp.data != snoop_read_data)) begin
        fail($sformatf("writeback snoop read of %h returned the wrong line", snoop_read_line));
      end
      if (snoop_read_super && snp_read_rsp.hit) begin
        fail($sformatf("superseded writeback of %h answered a snoop", snoop_read_line));
      end
      if (snp_read_rsp.hit) snoop_reads++;
    end
    snoop_read_pending = snp_read_valid;
    snoop_read_line    = snp_read_addr;
    snoop_read_super   = wb_super.exists(snp_read_addr);
    snoop_read_known   = wb_live.exists(snp_read_addr) && !snoop_read_super;
    if (snoop_read_known) snoop_read_data = wb_live[snp_read_addr];

    // Reset handshake
    if (!rst_n) begin
      if (!fab_reset) fail("fab_reset_o low in reset");
      if (fab_req_valid || fab_wdat_valid || fab_srsp_valid || fab_snp_credit) begin
        fail("fabric output active in reset");
      end
      if (miss_accept != 0 || wake_valid != 0) fail("miss port active in reset");
    end else if (cycle > reset_release && fab_reset) begin
      fail("fab_reset_o high after reset ended");
    end
    if (fab_snp_credit) begin
      snoop_credits++;
      if (cycle > reset_release + int'(Cfg.SnoopQueueDepth)) fail("snoop credit without a return");
    end
    // Fabric port
    if (fab_req_credit) req_credits++;
    if (fab_wdat_credit) wdat_credits++;
    if (fab_req_valid) begin
      if (req_credits == 0) fail("request without credit");
      req_credits--;
      home_request(fab_req);
    end
    if (fab_wdat_valid) begin
      if (wdat_credits == 0) fail("data beat without credit");
      wdat_credits--;
      // Snoop data leaves from the WDAT output flop one cycle after it was taken
      if (fab_wdat.snoop) begin
        if (!sdat_taken || fab_wdat != sdat_taken_beat) begin
          fail("snoop data beat out of order");
        end
        snoop_beats++;
      end else begin
        home_data(fab_wdat);
      end
    end
    if (fab_srsp_credit) srsp_credits++;
    // The SRSP leaves from its output flop one cycle after it was taken
    if (fab_srsp_valid) begin
      if (srsp_credits == 0) fail("snoop response without credit");
      srsp_credits--;
      if (!srsp_taken || fab_srsp != srsp_taken_rsp) fail("snoop response changed on its way");
      srsp_sent++;
    end else if (srsp_taken) begin
      fail("snoop response taken but not sent");
    end
    srsp_taken     = srsp_valid && srsp_ready;
    srsp_taken_rsp = srsp;
    if (srsp_valid && srsp_ready) srsp_pending = 0;

    if (token_valid && token_ready) begin
      token_step = token_release ? TOKEN_RELEASE_WAIT : TOKEN_WAIT;
    end
    if (token_grant) begin
      if (token_step != TOKEN_WAIT) fail("token granted without a request");
      token_step = TOKEN_HELD;
      token_hold = 20 + int'($urandom_range(200));
      tokens_granted++;
    end
    if (token_release_done) begin
      if (token_step != TOKEN_RELEASE_WAIT) fail("token release done without a release");
      token_step = TOKEN_IDLE;
      tokens_released++;
    end

    if (sdat_taken && !(fab_wdat_valid && fab_wdat.snoop)) fail("snoop data taken but not sent");
    sdat_taken      = sdat_valid && sdat_ready;
    sdat_taken_beat = sdat;
    if (sdat_valid && sdat_ready) begin
      sdat_beat = sdat_beat == 1 ? 2 : 0;
    end

    // The writeback buffer sees its COMP one cycle after the port
    if (wb_comp_valid) begin
      int id = int'(wb_comp_id);
      if (wb_expect_addr.exists(id)) begin
        wb_open.delete(wb_expect_addr[id]);
        wb_live.delete(wb_expect_addr[id]);
        wb_super.delete(wb_expect_addr[id]);
        wb_spec.delete(wb_expect_addr[id]);
        wb_expect_addr.delete(id);
      end
    end
    if (drain_valid && wb_alloc_ready[1]) begin
      void'(drain_queue.pop_front());
    end
    if (wb_alloc_valid[0] && wb_alloc_ready[0]) begin
      wb_live[wb_alloc[0].addr] = wb_alloc[0].data;
      wb_super.delete(wb_alloc[0].addr);
      wb_spec.delete(wb_alloc[0].addr);
    end
    if (fatal_valid) begin
      fatal_seen++;
    end

    // Misses, answered one cycle after they are presented
    for (int unsigned p = 0; p < 3; p++) begin
      if (miss_valid_answered[p] && miss_accept[p] && !miss_answered[p].store) begin
        pending_load_t load;
        int key = int'({miss_answered[p].thread, miss_answered[p].id});
        if (loads.exists(key)) fail($sformatf("load id %0d reused while waiting", key));
        load.line         = miss_answered[p].addr[PaddrBits-1:OffsetBits];
        load.offset       = miss_answered[p].addr[OffsetBits-1:0];
        load.size         = miss_answered[p].size;
        load.port         = p == 1;
        load.tracked      = miss_answered[p].tracked;
        load.seq          = miss_answered[p].seq;
        load.accepted     = cycle;
        load.error        = 1'b0;
        load.cached       = find_way(load.line) >= 0;
        load.rolled       = 1'b0;
        load.last_install = install_cycle.exists(load.line) ? install_cycle[load.line] : -1;
        loads[key]        = load;
        loads_accepted++;
      end else if (miss_valid_answered[p] && miss_accept[p]) begin
        parked_store_t store;
        store.thread  = miss_answered[p].thread;
        store.line    = miss_answered[p].addr[PaddrBits-1:OffsetBits];
        store.tracked = miss_answered[p].tracked;
        store.seq     = miss_answered[p].seq;
        parked.push_back(store);
      end
    end

    // Wakes, after the install of their line
    for (int unsigned p = 0; p < 2; p++) begin
      if (wake_valid[p] && wake_ready[p]) begin
        int key = int'({wake[p].thread, wake[p].id});
        if (!loads.exists(key)) begin
          fail($sformatf("wake of load %0d that is not waiting", key));
        end else begin
          pending_load_t load = loads[key];
          if (load.line != wake[p].addr[PaddrBits-1:OffsetBits] ||
              load.offset != wake[p].addr[OffsetBits-1:0] || load.size != wake[p].size) begin
            fail($sformatf("wake of load %0d with the wrong address", key));
          end
          if (load.port != p[0]) fail($sformatf("wake of load %0d on the wrong port", key));
          if (load.seq != wake[p].seq) fail($sformatf("wake of load %0d with the wrong seq", key));
          if (wake[p].tracked && !load.tracked && !load.rolled) begin
            fail("wake tracked for an untracked load");
          end
          // A load that joined an upgrade whose shared line was evicted wakes
          // without its line and misses again
          if (!wake[p].error && find_way(
                  load.line
              ) < 0 && !load.cached && fatal_seen == 0 && !dataless_grant.exists(
                  load.line
              ) && !(dropped.exists(
                  load.line
              ) && (!install_cycle.exists(
                  load.line
              ) || install_cycle[load.line] <= dropped[load.line])) && !(install_cycle.exists(
                  load.line
              ) && install_cycle[load.line] != load.last_install)) begin
            fail($sformatf("wake of load %0d before line %h is installed", key, load.line));
          end
          if (wake[p].error && fatal_seen == 0) fail("error wake without a fatal timeout");
          loads.delete(key);
          loads_woken++;
        end
      end
    end

    // Victim choice
    if (victim_valid && victim_ready) begin
      int unsigned set = int'(victim.set);
      int way = -1;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (way < 0 && !cache[set][w].valid) way = int'(w);
      end
      for (int unsigned w = 0; w < Ways; w++) begin
        if (prefer_victim && cache[set][w].valid && cache[set][w].addr == victim_line) begin
          way = int'(w);
        end
      end
      if (way < 0) way = int'($urandom_range(Ways - 1));
      victim_accept_cycle = cycle;
      victim_rsp_due = chance(p_victim_drop) ? -1 : cycle + 2;
      victim_rsp_set = set;
      victim_rsp_next = '0;
      victim_rsp_next.way = way_t'(way);
      victim_rsp_next.state.valid = cache[set][way].valid;
      victim_rsp_next.state.dirty = cache[set][way].dirty;
      victim_rsp_next.state.excl = cache[set][way].excl;
      victim_rsp_next.state.rd = cache[set][way].rd;
      victim_rsp_next.state.wr = cache[set][way].wr;
      victim_rsp_next.addr = cache[set][way].addr;
    end

    // Whole-line reads and writes
    if (line_rd_valid && line_rd_ready) begin
      line_rd_pending = 1'b1;
      line_rd_due     = cycle + (line_latency > 0 ? line_latency : 1 + int'($urandom_range(6)));
      line_rd_req     = line_rd;
      if (cache[line_rd.set][line_rd.way].valid &&
          cache[line_rd.set][line_rd.way].addr != line_rd.addr) begin
        fail($sformatf("line read of %h which is not at its way", line_rd.addr));
      end
      cache[line_rd.set][line_rd.way].read_out = 1'b1;
    end
    if (line_rd_rsp_valid) begin
      line_rd_pending = 1'b0;
    end
    if (line_wr_valid && line_wr_ready) begin
      cache_line_t old = cache[line_wr.set][line_wr.way];
      line_wr_pending = 1'b1;
      line_wr_due = cycle + (line_latency > 0 ? line_latency : 1 + int'($urandom_range(6)));
      line_wr_req = line_wr;
      line_writes[int'(line_wr.set)*Ways+int'(line_wr.way)] = line_wr;
      if (old.valid && (old.dirty || old.wr != 0) && !old.read_out) begin
        fail($sformatf("line %h overwritten before its read-out", old.addr));
      end
    end
    if (line_wr_done) begin
      line_wr_pending = 1'b0;
    end

    // Writeback allocation of a victim
    if (wb_alloc_valid[0] && wb_alloc_ready[0] && wb_alloc[0].kind == WB_KIND_KEEP_EXCL) begin
      int way = find_way(wb_alloc[0].addr);
      if (!copy_busy || wb_alloc[0].addr != copy_next.addr) fail("clean copy without a request");
      if (way < 0 || wb_alloc[0].data != cache[wb_alloc[0].addr[1:0]][way].data) begin
        fail($sformatf("clean copy of %h with the wrong data", wb_alloc[0].addr));
      end
    end else if (wb_alloc_valid[0] && wb_alloc_ready[0]) begin
      int way = find_way(wb_alloc[0].addr);
      if (way < 0) begin
        fail($sformatf("writeback of %h which is not cached", wb_alloc[0].addr));
      end else begin
        int unsigned set = int'(wb_alloc[0].addr[1:0]);
        if (wb_alloc[0].data != cache[set][way].data) begin
          fail($sformatf("writeback data of %h differs from the line", wb_alloc[0].addr));
        end
        // A flash after the victim was read may clear R, so only a full
        // writeback of a line that holds R is wrong
        if (wb_alloc[0].kind == WB_KIND_FULL && cache[set][way].rd != 0) begin
          fail($sformatf("writeback kind of %h does not follow its R bits", wb_alloc[0].addr));
        end
      end
      evictions_dirty++;
      wb_allocated[wb_alloc[0].addr] = 1'b1;
    end

    if (vb_insert_valid && vb_insert_ready) begin
      vb_entry_t entry;
      entry.owner = vb_insert.owner;
      entry.data = vb_insert.data;
      entry.committed = 1'b0;
      entry.drain = 0;
      entry.rolled = 1'b0;
      if (vb.exists(vb_insert.addr)) fail($sformatf("line %h inserted twice", vb_insert.addr));
      vb[vb_insert.addr] = entry;
      vb_taken[vb_insert.addr] = vb_insert.data;
      evictions_written++;
    end

    if (copy_valid && copy_ready) begin
      int unsigned set = int'(copy.set);
      copy_busy = 1'b1;
      // A copy whose line left its way is skipped, and only its store wakes
      if (!(cache[set][copy.way].valid && cache[set][copy.way].addr == copy.addr)) begin
        copy_busy    = 1'b0;
        copy_pending = 1'b0;
      end
    end
    if (copy_busy && u_mshr.u_copy.state_q == u_mshr.u_copy.C_SKIP) begin
      copy_busy    = 1'b0;
      copy_pending = 1'b0;
    end

    // The victim buffer withdraws the read in a rollback of its owner
    if (vb_read_valid && vb_read_ready && !flash.rollback[vb_read_owner]) begin
      if (!vb.exists(vb_read_addr)) begin
        fail($sformatf("victim-buffer read of %h which it does not hold", vb_read_addr));
      end
      vb_read_pending = 1'b1;
      vb_read_line    = vb_read_addr;
      vb_read_due     = cycle + 1 + int'($urandom_range(5));
      if (vb.exists(vb_read_addr)) begin
        swap[vb_read_addr] = vb[vb_read_addr];
        vb.delete(vb_read_addr);
      end
    end
    if (vb_read_rsp_valid) begin
      vb_read_pending = 1'b0;
    end

    // Time the install contexts spend per line
    if (u_mshr.u_install.u_seq.active != 0) install_busy_cycles++;
    if ($countones(u_mshr.u_install.u_seq.active) > 1) install_overlap_cycles++;
    state_cycles[int'(u_mshr.u_install.u_seq.state_q[0])]++;
    if (update_valid && update.kind == UPD_INSTALL) installs_done++;

    // A dropped swap-back installs nothing
    if (u_mshr.move_valid && u_mshr.move.kind == stv_mshr_pkg::INSTALL_DROP) begin
      swap.delete(u_mshr.move.addr);
      dropped[u_mshr.move.addr] = cycle;
    end
    if (update_valid && update.kind == UPD_INVALIDATE) begin
      dropped[update.addr] = cycle;
    end

    // Line state updates
    if (update_valid) begin
      updates_seen++;
      apply_update(update);
    end

    // Aborts
    if (abort_valid) begin
      if (abort_req.cause == CAUSE_FABRIC) begin
        fabric_aborts++;
      end else if (abort_req.cause == CAUSE_ECC) begin
        ecc_aborts++;
      end else begin
        fail("abort with an unexpected cause");
      end
      // The abort unit flashes in the next cycle
      if (abort_req.seq == ts[abort_req.thread].seq && ts[abort_req.thread].active &&
          !ts[abort_req.thread].doomed) begin
        flash_request.rollback[abort_req.thread] = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line state updates, checked against the eviction rules
  // ---------------------------------------------------------------------------

  function automatic void apply_update(line_update_t upd);
    int unsigned set = int'(upd.set);
    int unsigned way = int'(upd.way);
    cache_line_t old = cache[set][way];
    if ((upd.kind == UPD_INSTALL || upd.kind == UPD_CLEAN) && snoop_set_lock_last.valid &&
        snoop_set_lock_last.set == upd.set) begin
      fail($sformatf("line %h changed in a set held by a snoop", upd.addr));
    end
    unique case (upd.kind)
      UPD_INSTALL: begin
        logic [Threads-1:0] readers;
        line_write_req_t line_wr_req;
        if (!line_writes.exists(set * Ways + way)) begin
          fail("install into a way that was not written");
        end else begin
          line_wr_req = line_writes[set*Ways+way];
          line_writes.delete(set * Ways + way);
        end
        if (find_way(upd.addr) >= 0) fail($sformatf("line %h installed twice", upd.addr));
        if (swap.exists(upd.addr) && swap[upd.addr].rolled) begin
          swap.delete(upd.addr);
        end else if (swap.exists(upd.addr)) begin
          if (line_wr_req.data != swap[upd.addr].data) begin
            fail($sformatf("line %h swapped back with the wrong data", upd.addr));
          end
          if (!upd.excl) fail("swap-back installed without exclusive");
          if (!upd.dirty) fail("swap-back installed clean");
          if (upd.wr != 0 && upd.wr != (Threads'(1) << swap[upd.addr].owner)) begin
            fail("swap-back installed with W of another thread");
          end
          swap.delete(upd.addr);
          swaps_done++;
        end else if (line_wr_req.poison != (fill_poison.exists(
                upd.addr
            ) ? fill_poison[upd.addr] : '0)) begin
          fail($sformatf("line %h installed with the wrong poison mask", upd.addr));
        end else if (line_wr_req.data != mem_get(upd.addr)) begin
          fail($sformatf("line %h installed with data that differs from memory", upd.addr));
        end else if (upd.wr != 0) begin
          fail("fill install sets W");
        end

        // The victim leaves by its kind. A written victim enters the victim
        // buffer while its line is still locked, before the install replaces
        // it, and a flash of the install cycle is applied by the receivers.
        if (old.valid && vb_taken.exists(old.addr)) begin
          if (vb_taken[old.addr] != old.data) begin
            fail($sformatf("line %h entered the victim buffer with the wrong data", old.addr));
          end
        end else if (old.valid) begin
          if ((old.wr & ~flash.rollback) != 0) begin
            fail($sformatf("written line %h left without its victim-buffer insert", old.addr));
          end else if (old.wr == 0 && old.dirty && !wb_allocated.exists(old.addr)) begin
            fail($sformatf("dirty line %h left without a writeback", old.addr));
          end
        end
        if (old.valid) begin
          vb_taken.delete(old.addr);
          wb_allocated.delete(old.addr);
          if ((old.rd & ~(flash.commit | flash.rollback)) != 0 &&
              !(sig_insert_valid && sig_insert.addr == old.addr &&
                (sig_insert.thread & ~(flash.commit | flash.rollback)) ==
                (old.rd & ~(flash.commit | flash.rollback)))) begin
            fail($sformatf("read-set line %h left without its signature insert", old.addr));
          end
        end

        // R bits only for current, undoomed tracked targets
        readers = '0;
        foreach (loads[key]) begin
          if (loads[key].line == upd.addr && loads[key].accepted < cycle && loads[key].tracked &&
              !loads[key].rolled &&
              loads[key].seq == ts[key[6]].seq && ts[key[6]].active && !ts[key[6]].doomed &&
              !flash.rollback[key[6]] && !flash.commit[key[6]]) begin
            readers[key[6]] = 1'b1;
          end
        end
        if ((upd.rd & ~(flash.commit | flash.rollback)) != readers && upd.wr == 0 &&
            upd.excl == 0) begin
          fail($sformatf("install of %h sets R %b, expected %b", upd.addr, upd.rd, readers));
        end

        cache[set][way].valid    = 1'b1;
        cache[set][way].dirty    = 1'b0;
        cache[set][way].excl     = upd.excl;
        cache[set][way].rd       = upd.rd;
        cache[set][way].wr       = upd.wr;
        cache[set][way].addr     = upd.addr;
        cache[set][way].data     = line_wr_req.data;
        cache[set][way].read_out = 1'b0;
        install_cycle[upd.addr]  = cycle;
        granted[upd.addr]        = 1'b1;
      end
      UPD_UPGRADE: begin
        if (!old.valid || old.addr != upd.addr) begin
          fail($sformatf("upgrade of %h at a way that does not hold it", upd.addr));
        end
        cache[set][way].excl = 1'b1;
        granted[upd.addr]    = 1'b1;
      end
      UPD_SET_WRITE: begin
        cache[set][way].dirty = 1'b1;
        cache[set][way].wr |= upd.wr;
      end
      UPD_INVALIDATE: begin
        cache[set][way].valid = 1'b0;
        cache[set][way].rd    = '0;
        cache[set][way].wr    = '0;
      end
      UPD_CLEAN: begin
        if (!copy_busy || upd.addr != copy_next.addr || !old.valid || old.addr != upd.addr) begin
          fail($sformatf("CLEAN of %h without its copy", upd.addr));
        end
        cache[set][way].dirty = 1'b0;
        copy_busy    = 1'b0;
        copy_pending = 1'b0;
        copies_done++;
      end
      default: fail("unexpected update kind");
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Random pipes: plan misses one cycle ahead, as the lookup would
  // ---------------------------------------------------------------------------

  function automatic int free_load_id(thread_t thread);
    for (int step = 0; step < 64; step++) begin
      int id = (load_id_next[thread] + step) % 64;
      if (!loads.exists(int'({thread, 6'(id)}))) begin
        load_id_next[thread] = (id + 1) % 64;
        return id;
      end
    end
    return -1;
  endfunction

  // The pipes' own line updates, seen by the unit at the same edge as the model
  function automatic void pipe_update(int unsigned port, line_update_e kind, line_addr_t line,
                                      int way, thread_t thread, bit mark);
    update_all_valid[port]  = 1'b1;
    update_all[port]        = '0;
    update_all[port].kind   = kind;
    update_all[port].set    = set_t'(line[1:0]);
    update_all[port].way    = way_t'(way);
    update_all[port].thread = thread;
    update_all[port].addr   = line;
    if (kind == UPD_SET_READ) update_all[port].rd[thread] = mark;
    if (kind == UPD_SET_WRITE) update_all[port].wr[thread] = mark;
    // A store to a line with a writeback in flight supersedes that entry
    if (kind == UPD_SET_WRITE && wb_live.exists(line)) begin
      if (!mark) begin
        wb_super[line] = 1'b1;
      end else begin
        if (!wb_spec.exists(line)) wb_spec[line] = '0;
        wb_spec[line][thread] = 1'b1;
      end
    end
  endfunction

  function automatic void plan_random();
    for (int unsigned p = 0; p < 3; p++) begin
      if (!(p == 2 && plan_next[2].valid)) begin
        plan_next[p].valid = 1'b0;
        plan_next[p].req   = '0;
      end
    end

    for (int unsigned p = 0; p < 2; p++) begin
      if (chance(p_load)) begin
        line_addr_t line = pool_line($urandom_range(PoolSets * PoolTags - 1));
        thread_t thread = 1'($urandom_range(1));
        int id = free_load_id(thread);
        int way = find_way(line);
        int unsigned set = int'(line[1:0]);
        bit in_vb = vb.exists(line);
        if (locked(line) || (in_vb && vb[line].owner != thread)) begin
          // Replayed, or a conflict that the pipes resolve
        end else if (id >= 0 && way < 0) begin
          plan_next[p].valid             = 1'b1;
          plan_next[p].req.port          = p == 0 ? PORT_LD0 : PORT_LD1;
          plan_next[p].req.thread        = thread;
          plan_next[p].req.id            = 6'(id);
          plan_next[p].req.addr          = {line, 3'($urandom_range(7)), 3'b000};
          plan_next[p].req.size          = SIZE_8;
          plan_next[p].req.tracked       = ts[thread].active && chance(700);
          plan_next[p].req.seq           = ts[thread].seq;
          plan_next[p].req.victim_buffer = in_vb;
        end else if (way >= 0 && ts[thread].active && !ts[thread].doomed &&
                     cache[set][way].wr[!thread] == 1'b0 && chance(
                p_hit_write
            )) begin
          // A tracked load hit sets R
          cache[set][way].rd[thread] = 1'b1;
          pipe_update(p, UPD_SET_READ, line, way, thread, 1'b1);
        end
      end
    end

    if (!plan_next[2].valid && chance(p_store)) begin
      line_addr_t line = pool_line($urandom_range(PoolSets * PoolTags - 1));
      thread_t thread = 1'($urandom_range(1));
      int way = find_way(line);
      int unsigned set = int'(line[1:0]);
      bit tracked = ts[thread].active && !ts[thread].doomed && chance(p_tracked_store);
      bit in_vb = vb.exists(line);
      if (locked(line) || (in_vb && vb[line].owner != thread)) begin
        // Parked behind an interlock or a conflict
      end else if (way >= 0 && cache[set][way].excl) begin
        if (cache[set][way].wr[!thread] || (tracked && cache[set][way].rd[!thread])) begin
          // A conflict, left to the pipes
        end else if (tracked && cache[set][way].dirty && !cache[set][way].wr[thread]) begin
          // The first tracked store to a dirty line copies it first
          if (!copy_pending && chance(p_hit_write)) begin
            copy_pending   = 1'b1;
            copy_next      = '0;
            copy_next.set  = set_t'(set);
            copy_next.way  = way_t'(way);
            copy_next.addr = line;
            copies_started++;
          end
        end else if (chance(p_hit_write)) begin
          cache[set][way].dirty = 1'b1;
          cache[set][way].data  = random_line();
          if (tracked) cache[set][way].wr[thread] = 1'b1;
          pipe_update(UpdateSt, UPD_SET_WRITE, line, way, thread, tracked);
        end
      end else begin
        plan_store(thread, line);
        plan_next[2].req.victim_buffer = in_vb;
        plan_next[2].req.tracked       = tracked;
      end
    end
  endfunction

  // Parked stores retry after a store wake
  function automatic void retry_stores();
    int count = parked.size();
    for (int i = 0; i < count; i++) begin
      parked_store_t store = parked.pop_front();
      int way = find_way(store.line);
      if (way >= 0 && cache[store.line[1:0]][way].excl) begin
        stores_done++;
      end else if (!plan_next[2].valid) begin
        plan_next[2].valid = 1'b1;
        plan_next[2].req = '0;
        plan_next[2].req.port = PORT_ST;
        plan_next[2].req.thread = store.thread;
        plan_next[2].req.addr = {store.line, 6'b0};
        plan_next[2].req.size = SIZE_8;
        plan_next[2].req.store = 1'b1;
        plan_next[2].req.upgrade = way >= 0;
        plan_next[2].req.victim_buffer = vb.exists(store.line) &&
            vb[store.line].owner == store.thread;
        plan_next[2].req.seq = store.seq;
        plan_next[2].way = way;
      end else begin
        parked.push_back(store);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transactions: begin, abort and commit at random
  // ---------------------------------------------------------------------------

  function automatic void random_flash();
    flash = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (!ts[t].active) begin
        if (chance(p_flash * 4)) begin
          ts[t].active = 1'b1;
          ts[t].doomed = 1'b0;
          ts[t].seq    = ts[t].seq + 1'b1;
        end
      end else if (ts[t].doomed) begin
        if (chance(p_flash * 4)) ts[t].active = 1'b0;
      end else if (chance(p_flash)) begin
        flash.rollback[t] = 1'b1;
      end else if (chance(p_flash)) begin
        flash.commit[t] = 1'b1;
      end
    end
  endfunction

  function automatic void apply_flash();
    foreach (wb_spec[line]) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flash.commit[t] && wb_spec[line][t]) wb_super[line] = 1'b1;
        if (flash.commit[t] || flash.rollback[t]) wb_spec[line][t] = 1'b0;
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (flash.rollback[t] || flash.commit[t]) begin
        for (int unsigned set = 0; set < PoolSets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            if (flash.rollback[t] && cache[set][way].wr[t]) cache[set][way].valid = 1'b0;
            cache[set][way].rd[t] = 1'b0;
            cache[set][way].wr[t] = 1'b0;
          end
        end
        foreach (loads[key]) begin
          if (key[6] == t && flash.rollback[t]) loads[key].rolled = 1'b1;
        end
      end
      foreach (swap[addr]) begin
        if (swap[addr].owner == t && flash.rollback[t]) swap[addr].rolled = 1'b1;
      end
      foreach (vb[addr]) begin
        if (vb[addr].owner == t && flash.rollback[t]) begin
          vb.delete(addr);
          vb_taken.delete(addr);
        end else if (vb[addr].owner == t && flash.commit[t]) begin
          vb[addr].committed = 1'b1;
          vb[addr].drain     = cycle + 20;
        end
      end
      if (flash.rollback[t]) begin
        ts[t].doomed = 1'b1;
      end else if (flash.commit[t]) begin
        ts[t].active = 1'b0;
      end
    end
  endfunction

  // ===========================================================================
  // Directed sequences
  // ===========================================================================

  function automatic void plan_load(int p, thread_t thread, line_addr_t line, bit tracked);
    int id = free_load_id(thread);
    plan_next[p].valid       = 1'b1;
    plan_next[p].req         = '0;
    plan_next[p].req.port    = p == 0 ? PORT_LD0 : PORT_LD1;
    plan_next[p].req.thread  = thread;
    plan_next[p].req.id      = 6'(id);
    plan_next[p].req.addr    = {line, 6'(8 * p)};
    plan_next[p].req.size    = SIZE_8;
    plan_next[p].req.tracked = tracked;
    plan_next[p].req.seq     = ts[thread].seq;
  endfunction

  function automatic void plan_store(thread_t thread, line_addr_t line);
    int way = find_way(line);
    plan_next[2].valid       = 1'b1;
    plan_next[2].req         = '0;
    plan_next[2].req.port    = PORT_ST;
    plan_next[2].req.thread  = thread;
    plan_next[2].req.addr    = {line, 6'b0};
    plan_next[2].req.size    = SIZE_8;
    plan_next[2].req.store   = 1'b1;
    plan_next[2].req.upgrade = way >= 0;
    plan_next[2].req.seq     = ts[thread].seq;
    plan_next[2].way         = way;
  endfunction

  // Counts of the directed checks
  int accepted_in_cycle;
  int requests_before;

  task automatic run_cycles(int count);
    repeat (count) begin
      one_cycle();
    end
  endtask

  function automatic bit line_planned(line_addr_t addr);
    for (int unsigned p = 0; p < 3; p++) begin
      if ((plan_next[p].valid && plan_next[p].req.addr[PaddrBits-1:OffsetBits] == addr) ||
          (plan_stage[p].valid && plan_stage[p].req.addr[PaddrBits-1:OffsetBits] == addr) ||
          (plan[p].valid && plan[p].req.addr[PaddrBits-1:OffsetBits] == addr)) begin
        return 1'b1;
      end
    end
    foreach (parked[i]) begin
      if (parked[i].line == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit plans_in_flight();
    for (int unsigned p = 0; p < 3; p++) begin
      if (plan_next[p].valid || plan_stage[p].valid || plan[p].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_idle(int limit);
    int start = cycle;
    while ((loads.size() != 0 || parked.size() != 0 || answers.size() != 0 ||
            line_busy.size() != 0 || wb_expect_addr.size() != 0 || plans_in_flight() ||
            u_mshr.u_file.valid != 0 || u_mshr.u_install.valid_q != 0) &&
           cycle - start < limit) begin
      one_cycle();
    end
    run_cycles(50);
  endtask

  // All stimulus and checking runs in this one process, so that the test
  // sequences below only wait for it.
  event cycle_done;
  bit   running;

  always @(negedge clk) begin
    if (running) begin
      cycle_work();
      #1;
      cycle_check();
      ->cycle_done;
    end
  end

  task automatic one_cycle();
    @(cycle_done);
  endtask

  flash_t flash_request;

  function automatic void cycle_work();
    cycle++;
    update_all_valid = '0;
    update_all       = '0;
    // Flashes take effect in the cycle that presents them
    if (stimulus_on && p_flash > 0) begin
      random_flash();
    end else begin
      flash = '0;
    end
    flash = flash | flash_request;
    flash_request = '0;
    for (int unsigned p = 0; p < 3; p++) begin
      plan[p]            = plan_stage[p];
      plan_stage[p]      = plan_next[p];
      plan_next[p].valid = 1'b0;
      // A load that meets an interlock in its lookup is replayed
      if (plan_stage[p].valid && locked(plan_stage[p].req.addr[PaddrBits-1:OffsetBits])) begin
        plan_stage[p].valid = 1'b0;
        if (plan_stage[p].req.store) parked.push_back(store_of(plan_stage[p].req));
      end
    end
    lookup_rsp    = '0;
    vb_lookup_rsp = '0;
    for (int unsigned p = 0; p < 3; p++) begin
      line_addr_t line = plan_stage[p].req.addr[PaddrBits-1:OffsetBits];
      if (plan_stage[p].valid && vb.exists(line)) begin
        vb_lookup_rsp[p].hit       = 1'b1;
        vb_lookup_rsp[p].owner     = vb[line].owner;
        vb_lookup_rsp[p].committed = vb[line].committed;
      end
    end

    // Committed entries drain to memory after a while
    foreach (vb[addr]) begin
      // An entry with a swap-back on its way is not drained
      if (vb[addr].committed && vb[addr].drain <= cycle && !line_planned(
              addr
          ) && !locked(
              addr
          )) begin
        mem[addr] = vb[addr].data;
        vb.delete(addr);
      end
    end
    if (plan_stage[2].valid && plan_stage[2].way >= 0) begin
      lookup_rsp[2].hit = 1'b1;
      lookup_rsp[2].way = way_t'(plan_stage[2].way);
    end
    drive_cycle();
  endfunction

  // Line that a load pipe invalidates in the cycle of its UPGRADE update
  bit         meet_armed;
  line_addr_t meet_line;

  function automatic void cycle_check();
    plan_answered       = plan_prev;
    miss_valid_answered = miss_valid_prev;
    miss_answered       = miss_prev;
    sample_cycle();
    if (meet_armed && update_valid && update.kind == UPD_UPGRADE && update.addr == meet_line) begin
      int unsigned set = int'(update.set);
      int unsigned way = int'(update.way);
      pipe_update(UpdateLd0, UPD_INVALIDATE, meet_line, way, 1'b0, 1'b0);
      cache[set][way].valid = 1'b0;
      cache[set][way].rd    = '0;
      cache[set][way].wr    = '0;
      meet_armed            = 1'b0;
    end
    for (int unsigned p = 0; p < 3; p++) begin
      if (plan_answered[p].valid && plan_answered[p].req.store && !miss_accept[p]) begin
        parked.push_back(store_of(plan_answered[p].req));
      end
    end
    plan_prev       = plan;
    miss_valid_prev = miss_valid;
    miss_prev       = miss;
    if (store_wake || line_wake_valid) retry_stores();
    check_id_rest();
    apply_flash();
    if (stimulus_on) plan_random();
  endfunction

  function automatic parked_store_t store_of(miss_req_t req);
    parked_store_t store;
    store.thread  = req.thread;
    store.line    = req.addr[PaddrBits-1:OffsetBits];
    store.tracked = req.tracked;
    store.seq     = req.seq;
    return store;
  endfunction

  // A directed miss is presented two cycles after it is planned and answered
  // one cycle later
  task automatic issue();
    one_cycle();
    one_cycle();
    one_cycle();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Inputs hold idle values until the first cycle of stimulus, which follows
  // the first edge out of reset
  function automatic void idle_inputs();
    miss_valid        = '0;
    miss              = '0;
    lookup_rsp        = '0;
    vb_lookup_rsp     = '0;
    wake_ready        = '0;
    copy_valid        = 1'b0;
    copy              = '0;
    snp_set_lock      = '0;
    snoop_set_lock_last = '0;
    victim_ready      = 1'b0;
    victim_rsp_valid  = 1'b0;
    victim_rsp        = '0;
    update_all_valid  = '0;
    update_all        = '0;
    line_rd_ready     = 1'b0;
    line_rd_rsp_valid = 1'b0;
    line_rd_rsp       = '0;
    line_wr_ready     = 1'b0;
    line_wr_done      = 1'b0;
    vb_insert_ready   = 1'b0;
    vb_read_ready     = 1'b0;
    vb_read_rsp_valid = 1'b0;
    vb_read_rsp       = '0;
    fab_req_credit    = 1'b0;
    fab_wdat_credit   = 1'b0;
    fab_srsp_credit   = 1'b0;
    fab_rsp_valid     = 1'b0;
    fab_rsp           = '0;
    fab_rdat_valid    = 1'b0;
    fab_rdat          = '0;
    thread_state      = '0;
    snp_lookup_valid  = 1'b0;
    snp_lookup_addr   = '0;
    snp_read_valid    = 1'b0;
    snp_read_addr     = '0;
    token_valid       = 1'b0;
    token_release     = 1'b0;
    srsp_valid        = 1'b0;
    srsp              = '0;
    sdat_valid        = 1'b0;
    sdat              = '0;
    drain_valid       = 1'b0;
    drain_alloc       = '0;
  endfunction

  // rst_n starts from a random value. It is raised first so that its fall
  // resets the flops before the first clock edge, as the asynchronous reset
  // does in silicon. Held low from time 0 it has no falling edge, and the
  // flops keep their random start values until the first edge.
  task automatic reset_all();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    idle_inputs();
    #1;
    errors = 0;
    cycle = 0;
    clear_models();
    flash = '0;
    flash_request = '0;
    ras_ctrl = '0;
    ras_ctrl.fab_timeout = 16'(timeout);
    credit_hold = 0;
    snoop_credits = 0;
    hold_answers = 1'b0;
    prefer_victim = 1'b0;
    updates_seen = 0;
    uniques_sent = 0;
    acks_seen = 0;
    meet_armed = 1'b0;

    // Reset state before the first clock edge
    if (u_mshr.u_file.valid != '0) fail("an MSHR is busy after the fall of rst_n");
    if (u_mshr.u_fill.wr_en_i) fail("the fill buffer is written after the fall of rst_n");

    // Reset cycles
    repeat (3) begin
      @(negedge clk);
      if (u_mshr.u_fill.wr_en_i || mshr_req_valid) fail("fill write or request in reset");
    end
    rst_n = 1'b1;
    running = 1'b1;
    reset_release = 1;
  endtask

  task automatic test_random();
    stimulus_on = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      one_cycle();
    end
    stimulus_on = 1'b0;
    wait_idle(20000);
  endtask

  task automatic test_coalesce();
    line_addr_t line = pool_line(1);
    int requests_start;

    // Four loads to one line share an MSHR, the fifth is refused
    requests_start = requests_sent;
    home_latency   = 100;
    plan_load(0, 0, line, 1'b0);
    plan_load(1, 1, line, 1'b0);
    issue();
    if (!(miss_accept[0] && miss_accept[1])) fail("same-cycle loads to one line refused");
    plan_load(0, 0, line, 1'b0);
    plan_load(1, 1, line, 1'b0);
    issue();
    if (!(miss_accept[0] && miss_accept[1])) fail("third and fourth loads refused");
    plan_load(0, 0, line, 1'b0);
    issue();
    if (miss_accept[0]) fail("fifth load to one line accepted");
    run_cycles(5);
    home_latency = 40;
    if (requests_sent - requests_start != 1)
      fail($sformatf("%0d requests for one line", requests_sent - requests_start));
    wait_idle(5000);
  endtask

  task automatic test_full();
    // Every MSHR busy, then one more line is refused
    p_credit = 0;
    for (int unsigned m = 0; m < Cfg.Mshrs; m++) begin
      plan_load(0, 0, pool_line(64 + m), 1'b0);
      issue();
      if (!miss_accept[0]) fail($sformatf("miss %0d refused with MSHRs free", m));
    end
    plan_load(0, 0, pool_line(200), 1'b0);
    issue();
    if (miss_accept[0]) fail("miss accepted with every MSHR busy");
    p_credit = 500;
    wait_idle(20000);
  endtask

  task automatic test_store_join();
    line_addr_t line = pool_line(3);
    int upgrades = upgrades_sent;

    // A load misses, a store joins after the request left, the fill comes
    // shared, and the MSHR upgrades after the install.
    p_ready = 1000;
    p_excl = 0;
    home_latency = 60;
    plan_load(0, 0, line, 1'b1);
    issue();
    run_cycles(3);
    plan_store(1, line);
    issue();
    if (!miss_accept[2]) fail("store joining a read miss refused");
    home_latency = 40;
    wait_idle(5000);
    if (upgrades_sent == upgrades) fail("no UPGRADE after a store joined a shared fill");
    if (find_way(line) < 0 || !cache[line[1:0]][find_way(line)].excl) begin
      fail("line not exclusive after the upgrade");
    end
    if (stores_done == 0) fail("store not woken after the upgrade");
  endtask

  task automatic test_upgrade_data();
    line_addr_t line = pool_line(5);
    int way;

    // A shared line, then a store upgrade, while the line is lost before the
    // home answers, so the answer carries data.
    plan_load(0, 0, line, 1'b0);
    issue();
    wait_idle(5000);
    way = find_way(line);
    if (way < 0) begin
      fail("line not installed");
      return;
    end
    cache[line[1:0]][way].excl = 1'b0;
    plan_store(0, line);
    one_cycle();
    // A snoop takes the shared line after the store's lookup, before the
    // home takes the upgrade
    cache[line[1:0]][way].valid = 1'b0;
    one_cycle();
    one_cycle();
    if (!miss_accept[2]) fail("upgrade refused");
    wait_idle(5000);
    if (find_way(line) < 0) fail("upgrade answered with data did not install");
  endtask

  // A store to a shared line sends UPGRADE, and the line is evicted before the
  // home node answers. The home node still counts the L1 as a sharer, so it
  // answers RSP_GRANT_E without data. That answer must change no line, the
  // UPGRADE must send its COMP_ACK, and the store must miss again with one
  // RD_UNIQUE.
  task automatic test_upgrade_lost();
    line_addr_t  line = pool_line(6);
    line_addr_t  intruder = pool_line(6 + 4 * Ways);
    int unsigned set = int'(line[1:0]);
    int          upgrades;
    int          uniques;
    int          stores;
    int          changes;
    int          acks;
    int          start;
    int          way;
    bit          lost;

    // Fill the set with shared lines
    p_excl  = 0;
    p_retry = 0;
    for (int unsigned k = 0; k < Ways; k++) begin
      plan_load(0, 0, pool_line(6 + 4 * k), 1'b0);
      issue();
    end
    wait_idle(5000);
    way = find_way(line);
    if (way < 0 || cache[set][way].excl) begin
      fail("upgrade_lost: line not held shared");
      return;
    end

    // UPGRADE out, answer held back
    hold_answers = 1'b1;
    held_line    = line;
    upgrades     = upgrades_sent;
    plan_store(0, line);
    issue();
    if (!miss_accept[2]) fail("upgrade_lost: store to the shared line refused");
    start = cycle;
    while (upgrades_sent == upgrades && cycle - start < 500) one_cycle();
    if (upgrades_sent != upgrades + 1) fail("upgrade_lost: no UPGRADE sent");

    // Evict the line
    prefer_victim = 1'b1;
    victim_line   = line;
    plan_load(1, 1, intruder, 1'b0);
    issue();
    start = cycle;
    while (find_way(intruder) < 0 && cycle - start < 2000) one_cycle();
    prefer_victim = 1'b0;
    if (find_way(line) >= 0) fail("upgrade_lost: line not evicted");
    if (find_way(intruder) < 0) fail("upgrade_lost: evicting line not installed");

    // The MSHR takes the eviction at the edge after the install update
    one_cycle();
    lost = 1'b0;
    for (int unsigned m = 0; m < Cfg.Mshrs; m++) begin
      if (u_mshr.u_file.valid[m] && u_mshr.u_file.addr_q[m] == line && u_mshr.u_file.lost_q[m]) begin
        lost = 1'b1;
      end
    end
    if (!lost) fail("upgrade_lost: the eviction did not mark the UPGRADE lost");

    // RSP_GRANT_E without data, then one RD_UNIQUE
    uniques      = uniques_sent;
    stores       = stores_done;
    changes      = updates_seen;
    acks         = acks_seen;
    hold_answers = 1'b0;
    start        = cycle;
    while (uniques_sent == uniques && cycle - start < 2000) one_cycle();
    if (updates_seen != changes) begin
      fail($sformatf("upgrade_lost: %0d line updates on the grant", updates_seen - changes));
    end
    if (!dataless_grant.exists(line)) fail("upgrade_lost: the UPGRADE was answered with data");
    if (acks_seen == acks) fail("upgrade_lost: no COMP_ACK before the RD_UNIQUE");
    wait_idle(5000);
    if (uniques_sent - uniques != 1) begin
      fail($sformatf("upgrade_lost: %0d RD_UNIQUE after the grant, expected 1",
                     uniques_sent - uniques));
    end
    if (upgrades_sent != upgrades + 1) fail("upgrade_lost: UPGRADE sent again");
    way = find_way(line);
    if (way < 0 || !cache[set][way].excl) fail("upgrade_lost: line not exclusive after the store");
    if (stores_done == stores) fail("upgrade_lost: store never performed");
    way = find_way(intruder);
    if (way >= 0 && cache[set][way].excl) fail("upgrade_lost: the evicting line became exclusive");
  endtask

  // A load pipe invalidates a shared line in the very cycle its UPGRADE
  // reaches the line state. The invalidate wins, and the store must miss
  // again with one RD_UNIQUE.
  task automatic test_upgrade_meets_invalidate();
    line_addr_t  line = pool_line(7);
    int unsigned set = int'(line[1:0]);
    int          uniques;
    int          stores;
    int          start;
    int          way;

    p_excl  = 0;
    p_retry = 0;
    plan_load(0, 0, line, 1'b0);
    issue();
    wait_idle(5000);
    way = find_way(line);
    if (way < 0 || cache[set][way].excl) begin
      fail("upgrade_meets_invalidate: line not held shared");
      return;
    end

    meet_line  = line;
    meet_armed = 1'b1;
    uniques    = uniques_sent;
    stores     = stores_done;
    plan_store(0, line);
    issue();
    start = cycle;
    while (meet_armed && cycle - start < 2000) one_cycle();
    if (meet_armed) begin
      fail("upgrade_meets_invalidate: no UPGRADE update");
      meet_armed = 1'b0;
      return;
    end
    wait_idle(5000);
    if (uniques_sent - uniques != 1) begin
      fail($sformatf(
           "upgrade_meets_invalidate: %0d RD_UNIQUE after the UPGRADE, expected 1",
           uniques_sent - uniques
           ));
    end
    way = find_way(line);
    if (way < 0 || !cache[set][way].excl) begin
      fail("upgrade_meets_invalidate: line not exclusive after the store");
    end
    if (stores_done == stores) fail("upgrade_meets_invalidate: store never performed");
  endtask

  // Two MSHRs wait on open writebacks, the lower one's line clears early and
  // the higher one's stays open. The cleared line must be requested within
  // two rounds of the writeback poll.
  localparam int unsigned PollBound = 2 * 16;
  localparam int unsigned ShortHold = 40;
  localparam int unsigned LongHold = 400;

  task automatic check_wb_poll();
    line_addr_t early_line = pool_line(50);
    line_addr_t late_line = pool_line(51);
    int cleared;
    int sent_at;

    // Both misses meet an open writeback
    wb_hold_line[0] = early_line;
    wb_hold_line[1] = late_line;
    wb_hold_valid   = 2'b11;
    plan_load(0, 0, early_line, 1'b0);
    plan_load(1, 1, late_line, 1'b0);
    issue();
    if (!(miss_accept[0] && miss_accept[1])) fail("wb_poll: misses to held lines refused");
    one_cycle();
    if (u_mshr.u_file.waiting[1:0] != 2'b11) fail("wb_poll: MSHRs 0 and 1 not waiting");

    // Early line clears
    run_cycles(ShortHold);
    wb_hold_valid[0] = 1'b0;
    cleared          = cycle;
    sent_at          = -1;

    // Late line stays open
    while (cycle < cleared + LongHold) begin
      one_cycle();
      if (mshr_req_valid && mshr_req_ready && mshr_req.addr == early_line && sent_at < 0) begin
        sent_at = cycle;
      end
      if (mshr_req_valid && mshr_req.addr == late_line) begin
        fail("wb_poll: request for a line whose writeback is open");
      end
    end
    if (sent_at < 0 || sent_at - cleared > int'(PollBound)) begin
      fail($sformatf(
           "wb_poll: line %h not requested within %0d cycles of its writeback clearing",
           early_line,
           PollBound
           ));
    end else begin
      $display("wb_poll: line %h requested %0d cycles after its writeback cleared", early_line,
               sent_at - cleared);
    end

    // Release and drain
    wb_hold_valid = '0;
    wait_idle(5000);
  endtask

  task automatic test_wb_wait();
    line_addr_t line = pool_line(7);
    int way;
    int unsigned set = int'(line[1:0]);

    check_wb_poll();

    // A dirty line leaves, and a miss to it waits for its writeback's COMP
    plan_load(0, 0, line, 1'b0);
    issue();
    wait_idle(5000);
    way = find_way(line);
    cache[set][way].dirty = 1'b1;
    cache[set][way].data = random_line();
    home_latency = 200;
    for (int unsigned t = 1; t < 200 && find_way(line) >= 0; t++) begin
      plan_load(0, 0, pool_line(7 + 4 * 16 * t), 1'b0);
      issue();
      run_cycles(20);
    end
    plan_load(0, 1, line, 1'b0);
    issue();
    if (!miss_accept[0]) fail("miss after the eviction refused");
    home_latency = 40;
    wait_idle(20000);
    if (evictions_dirty == 0) fail("no dirty eviction");
  endtask

  // Both load ports offer misses to a full MSHR in every cycle while it waits
  // on an open writeback. Once the writeback clears, the line must still be
  // requested within the poll bound.
  task automatic test_wb_poll_busy();
    line_addr_t line = pool_line(52);
    int cleared = -1;
    int sent_at = -1;

    wb_hold_line[0] = line;
    wb_hold_valid   = 2'b01;
    home_latency    = 100;
    plan_load(0, 0, line, 1'b0);
    plan_load(1, 1, line, 1'b0);
    issue();
    if (!(miss_accept[0] && miss_accept[1])) fail("wb_poll_busy: first loads refused");
    plan_load(0, 0, line, 1'b0);
    plan_load(1, 1, line, 1'b0);
    issue();
    if (!(miss_accept[0] && miss_accept[1])) fail("wb_poll_busy: third and fourth loads refused");
    if (u_mshr.u_file.waiting == 0) fail("wb_poll_busy: MSHR not waiting");

    // Refused loads in every cycle
    for (int unsigned step = 0; step < ShortHold + LongHold && sent_at < 0; step++) begin
      if (step == ShortHold) begin
        wb_hold_valid[0] = 1'b0;
        cleared          = cycle;
      end
      plan_load(0, 0, line, 1'b0);
      plan_load(1, 1, line, 1'b0);
      one_cycle();
      if (miss_valid_answered[0] && miss_accept[0] &&
          miss_answered[0].addr[PaddrBits-1:OffsetBits] == line) begin
        fail("wb_poll_busy: fifth load to one line accepted");
      end
      if (mshr_req_valid && mshr_req_ready && mshr_req.addr == line) begin
        if (cleared < 0) fail("wb_poll_busy: request for a line whose writeback is open");
        sent_at = cycle;
      end
    end
    if (sent_at < 0 || sent_at - cleared > int'(PollBound)) begin
      fail($sformatf(
           "wb_poll_busy: line %h not requested within %0d cycles of its writeback clearing",
           line,
           PollBound
           ));
    end else begin
      $display("wb_poll_busy: line %h requested %0d cycles after its writeback cleared", line,
               sent_at - cleared);
    end

    home_latency = 40;
    wait_idle(5000);
  endtask

  // Three MSHRs wait on writebacks of their lines in the buffer. One
  // writeback is answered while the other two stay open, and its line must be
  // requested within the bound for a waiting miss. Each round answers a
  // different one of the three, so that the answered MSHR is not always the
  // one that the poll reaches next.
  localparam int unsigned WaitLines = 3;
  // Bound from a writeback's RSP_COMP to the REQ of a miss that waits on it
  localparam int unsigned WaitReqBound = 2 * Cfg.Mshrs + 3;

  task automatic test_wb_poll_rotate();
    for (int unsigned round = 0; round < WaitLines; round++) begin
      line_addr_t lines   [WaitLines];
      line_addr_t answered;
      int         answered_id;
      int         index;
      int         start;
      int         comp_at;
      int         sent_at;

      // Writebacks of three lines, their COMPs held
      for (int unsigned k = 0; k < WaitLines; k++) begin
        wb_alloc_t alloc;
        lines[k]            = pool_line(60 + WaitLines * round + k);
        comp_held[lines[k]] = 1'b1;
        alloc               = '0;
        alloc.kind          = WB_KIND_FULL;
        alloc.addr          = lines[k];
        alloc.data          = random_line();
        drain_queue.push_back(alloc);
      end
      start = cycle;
      while (!(wb_open.exists(lines[0]) && wb_open.exists(lines[1]) && wb_open.exists(lines[2])) &&
             cycle - start < 500) begin
        one_cycle();
      end
      if (drain_queue.size() != 0 || wb_open.size() != WaitLines) begin
        fail("wb_poll_rotate: writebacks not sent");
        return;
      end

      // Misses to the three lines
      plan_load(0, 0, lines[0], 1'b0);
      plan_load(1, 1, lines[1], 1'b0);
      issue();
      if (!(miss_accept[0] && miss_accept[1])) fail("wb_poll_rotate: first two misses refused");
      plan_load(0, 0, lines[2], 1'b0);
      issue();
      if (!miss_accept[0]) fail("wb_poll_rotate: third miss refused");
      one_cycle();
      if ($countones(u_mshr.u_file.waiting) != WaitLines) begin
        fail($sformatf("wb_poll_rotate: %0d MSHRs waiting, expected %0d",
                       $countones(u_mshr.u_file.waiting), WaitLines));
      end

      // One writeback answered, two held
      run_cycles(ShortHold);
      answered    = lines[round];
      answered_id = wb_open[answered];
      index       = -1;
      for (int unsigned m = 0; m < Cfg.Mshrs; m++) begin
        if (u_mshr.u_file.valid[m] && u_mshr.u_file.addr_q[m] == answered) index = int'(m);
      end
      comp_held.delete(answered);
      comp_at = -1;
      sent_at = -1;
      start   = cycle;
      while (cycle - start < int'(LongHold)) begin
        one_cycle();
        if (fab_rsp_valid && fab_rsp.op == RSP_COMP && int'(fab_rsp.id) == answered_id &&
            comp_at < 0) begin
          comp_at = cycle;
        end
        if (mshr_req_valid && mshr_req_ready && mshr_req.addr == answered && sent_at < 0) begin
          sent_at = cycle;
        end
        for (int unsigned k = 0; k < WaitLines; k++) begin
          if (k != round && mshr_req_valid && mshr_req.addr == lines[k]) begin
            fail("wb_poll_rotate: request for a line whose writeback is open");
          end
        end
      end
      if (comp_at < 0) begin
        fail($sformatf("wb_poll_rotate: writeback of %h not answered", answered));
      end else if (sent_at < 0 || sent_at - comp_at > int'(WaitReqBound)) begin
        fail($sformatf(
             "wb_poll_rotate: line %h of MSHR %0d not requested within %0d cycles of its COMP",
             answered,
             index,
             WaitReqBound
             ));
      end else begin
        $display("wb_poll_rotate: line %h of MSHR %0d requested %0d cycles after its COMP",
                 answered, index, sent_at - comp_at);
      end

      // Release and drain
      comp_held.delete();
      wait_idle(5000);
    end
  endtask

  // The reset checks of reset_all, then one miss. The make file runs this case
  // at several simulator seeds, because the flops' start values are its stimulus.
  task automatic test_reset_start();
    line_addr_t line = pool_line(13);

    plan_load(0, 0, line, 1'b0);
    issue();
    if (!miss_accept[0]) fail("first miss after reset refused");
    wait_idle(5000);
    if (find_way(line) < 0) fail("first miss after reset not installed");
  endtask

  task automatic test_tracked();
    line_addr_t line_a = pool_line(9);
    line_addr_t line_b = pool_line(10);

    // Tracked misses of a transaction that aborts before its fills must not
    // set R, those of the live transaction must.
    ts[0].active = 1'b1;
    ts[0].seq    = 8'd3;
    ts[1].active = 1'b1;
    ts[1].seq    = 8'd7;
    home_latency = 100;
    plan_load(0, 0, line_a, 1'b1);
    plan_load(1, 1, line_b, 1'b1);
    issue();
    run_cycles(5);
    flash_request.rollback[0] = 1'b1;
    one_cycle();
    home_latency = 40;
    wait_idle(5000);
    if (cache[line_a[1:0]][find_way(line_a)].rd != 0) fail("R set for an aborted load");
    if (cache[line_b[1:0]][find_way(line_b)].rd != 2'b10) fail("R missing for a live load");
  endtask

  task automatic test_retry();
    // Every first request is answered RETRY and comes again after the backoff
    p_retry = 1000;
    for (int unsigned i = 0; i < 4; i++) begin
      plan_load(0, 0, pool_line(20 + i), 1'b0);
      issue();
    end
    run_cycles(300);
    p_retry = 0;
    wait_idle(5000);
    if (retries_sent == 0) fail("no RETRY was sent");
  endtask

  task automatic test_resend();
    // The home drops the first request, so it is sent again with the other
    // generation and that answer completes the miss
    drops_left = 1;
    plan_load(0, 0, pool_line(31), 1'b0);
    issue();
    wait_idle(4 * timeout);
    if (resends_seen != 1) fail($sformatf("%0d resends, expected 1", resends_seen));
    if (fatal_seen != 0) fail("fatal timeout after an answered resend");
  endtask

  function automatic bit resting(int id);
    return id_watch[id].resent && id_watch[id].taken >= 0 && !id_watch[id].other &&
        cycle < id_watch[id].taken + timeout;
  endfunction

  task automatic test_rest_new_miss();
    line_addr_t first_line;
    line_addr_t other_line [2];
    int         rest_id;
    int         start;
    int         limit;

    // Miss whose request is dropped, so its resend takes the answer
    first_line = pool_line(29);
    drops_left = 1;
    plan_load(0, 0, first_line, 1'b0);
    issue();
    limit = cycle + 4 * timeout;
    while ((resends_seen == 0 || loads.size() != 0) && cycle < limit) one_cycle();
    rest_id = -1;
    foreach (last_req[id]) begin
      if (last_req[id].addr == first_line) rest_id = id;
    end
    if (rest_id < 0 || !resting(rest_id)) begin
      fail("the resent miss did not leave its id resting");
      return;
    end

    // Two misses on other lines while the id rests
    other_line[0] = pool_line(17);
    other_line[1] = pool_line(18);
    first_sent.delete();
    plan_load(0, 0, other_line[0], 1'b0);
    plan_load(1, 1, other_line[1], 1'b0);
    start = cycle;
    issue();
    while (first_sent.size() < 2 && cycle < start + RestMissCycles) one_cycle();
    for (int unsigned l = 0; l < 2; l++) begin
      if (!first_sent.exists(other_line[l])) begin
        fail($sformatf(
             "miss on line %h not sent within %0d cycles while id %0d rests",
             other_line[l],
             RestMissCycles,
             rest_id
             ));
      end
    end
    if (!resting(rest_id)) fail("the rest ended before the check");
    $display("rest_new_miss: id %0d rests, misses sent %0d cycles after they were planned",
             rest_id, cycle - start);
    wait_idle(4 * timeout);
  endtask

  // Reset of the models, as the home node does when the L1 signals reset
  function automatic void clear_models();
    for (int unsigned set = 0; set < PoolSets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        cache[set][way] = '{default: '0};
      end
    end
    loads.delete();
    parked.delete();
    vb.delete();
    swap.delete();
    answers.delete();
    line_busy.delete();
    wb_open.delete();
    wb_expect_addr.delete();
    wb_beats.delete();
    retry_at.delete();
    last_req.delete();
    granted.delete();
    dataless_grant.delete();
    dropped.delete();
    wb_allocated.delete();
    comp_held.delete();
    drain_queue.delete();
    install_cycle.delete();
    line_writes.delete();
    wb_live.delete();
    wb_super.delete();
    wb_spec.delete();
    sdat_beat = 0;
    sdat_taken = 0;
    snoop_lookup_pending = 1'b0;
    snoop_read_pending = 1'b0;
    token_step = TOKEN_IDLE;
    srsp_pending = 0;
    srsp_taken = 0;
    srsp_credits = 0;
    snoop_set_hold = 0;
    copy_pending = 1'b0;
    copy_busy = 1'b0;
    vb_read_pending = 1'b0;
    line_rd_pending = 1'b0;
    line_wr_pending = 1'b0;
    victim_rsp_due = -1;
    victim_accept_cycle = -2;
    req_credits = 0;
    wdat_credits = 0;
    ts = '0;
    foreach (plan_next[p]) begin
      plan_next[p].valid  = 1'b0;
      plan_stage[p].valid = 1'b0;
      plan[p].valid       = 1'b0;
    end
  endfunction

  task automatic test_reset();
    bit accepted_first;

    // Reset in the middle of random traffic, a miss in the first cycle after
    // it, and random traffic again
    p_flash = 2;
    p_tracked_store = 500;
    stimulus_on = 1'b1;
    run_cycles(3000);
    stimulus_on = 1'b0;
    rst_n = 1'b0;
    clear_models();
    snoop_credits = 0;
    run_cycles(3);
    plan_load(0, 1, pool_line(40), 1'b0);
    one_cycle();
    rst_n = 1'b1;
    reset_release = cycle + 1;
    credit_hold = cycle + 12;
    one_cycle();
    one_cycle();
    accepted_first = miss_valid_answered[0] && miss_accept[0];
    if (!accepted_first) fail("miss in the first cycle after reset refused");
    run_cycles(8);
    if (snoop_credits != int'(Cfg.SnoopQueueDepth)) begin
      fail($sformatf("%0d snoop credits after reset", snoop_credits));
    end
    stimulus_on = 1'b1;
    run_cycles(3000);
    stimulus_on = 1'b0;
    wait_idle(20000);
  endtask

  task automatic test_timeout();
    // The home drops a request and then its resend, so the MSHR fails and its
    // loads return ERROR with the transaction aborted
    ts[0].active = 1'b1;
    ts[0].seq    = 8'd1;
    drops_left = 2;
    plan_load(0, 0, pool_line(30), 1'b1);
    issue();
    run_cycles(4 * timeout + 50);
    if (fatal_seen == 0) fail("no fatal timeout");
    if (fabric_aborts == 0) fail("no FABRIC abort for the failed miss");
    wait_idle(5000);
  endtask

  // ===========================================================================
  // Writeback allocation fairness, on a buffer of its own
  // ===========================================================================

  logic           [1:0] fair_valid;
  wb_alloc_t      [1:0] fair_alloc;
  logic           [1:0] fair_ready;
  logic                 fair_req_valid;
  fab_req_t             fair_req;
  logic                 fair_wdat_valid;
  fab_wdat_t            fair_wdat;
  logic                 fair_comp_valid;
  fab_id_t              fair_comp_id;
  logic [SearchPorts-1:0] fair_search_hit;
  logic                 fair_lookup_hit;
  logic                 fair_read_rsp_valid;
  wb_search_rsp_t       fair_read_rsp;
  logic                 fair_err_valid;
  err_event_t           fair_err;

  stv_wb #(
      .Cfg(Cfg)
  ) u_wb_fair (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_valid_i       (fair_valid),
      .alloc_i             (fair_alloc),
      .alloc_ready_o       (fair_ready),
      .copy_owner_i        ('0),
      .search_addr_i       ('0),
      .search_hit_o        (fair_search_hit),
      .snp_lookup_valid_i  (1'b0),
      .snp_lookup_addr_i   ('0),
      .snp_lookup_hit_o    (fair_lookup_hit),
      .snp_lookup_busy_o   (),
      .snp_read_valid_i    (1'b0),
      .snp_read_addr_i     ('0),
      .snp_read_rsp_valid_o(fair_read_rsp_valid),
      .snp_read_rsp_o      (fair_read_rsp),
      .fab_req_valid_o     (fair_req_valid),
      .fab_req_o           (fair_req),
      .fab_req_ready_i     (1'b1),
      .fab_wdat_valid_o    (fair_wdat_valid),
      .fab_wdat_o          (fair_wdat),
      .fab_wdat_ready_i    (1'b1),
      .fab_comp_valid_i    (fair_comp_valid),
      .fab_comp_id_i       (fair_comp_id),
      .fab_fatal_valid_i   (1'b0),
      .fab_fatal_id_i      ('0),
      .update_all_valid_i  ('0),
      .update_all_i        ('0),
      .flash_i             ('0),
      .err_valid_o         (fair_err_valid),
      .err_o               (fair_err)
  );

  bit fair_on;
  int fair_next_line;
  int fair_last_contested;
  int fair_contested;
  int fair_grants         [2];
  int fair_comp_due       [int];

  initial begin
    fair_valid = '0;
    fair_alloc = '0;
    fair_comp_valid = 1'b0;
    fair_comp_id = '0;
  end

  // Both ports ask with lines of their own. The buffer judges a line in the
  // cycle before it takes it, so an allocation is contested when the other
  // port was offering in that cycle too. A waiting port sees at most one
  // allocation of the other before its own.
  logic [1:0] fair_taken;
  logic [1:0] fair_judged;
  int         fair_passed [2];

  always @(negedge clk) begin
    if (fair_on) begin
      fair_judged = fair_valid & ~fair_taken;
      fair_valid = fair_valid & ~fair_taken;
      fair_comp_valid = 1'b0;
      foreach (fair_comp_due[id]) begin
        if (!fair_comp_valid && fair_comp_due[id] <= cycle) begin
          fair_comp_valid = 1'b1;
          fair_comp_id    = fab_id_t'(id);
        end
      end
      if (fair_comp_valid) fair_comp_due.delete(int'(fair_comp_id));
      for (int port = 0; port < 2; port++) begin
        if (!fair_valid[port] && chance(900)) begin
          fair_valid[port]      = 1'b1;
          fair_alloc[port]      = '0;
          fair_alloc[port].kind = WB_KIND_FULL;
          fair_alloc[port].addr = line_addr_t'(32'h0004_0000 + fair_next_line);
          fair_alloc[port].data = random_line();
          fair_next_line++;
        end
      end
      #1;
      fair_taken = fair_valid & fair_ready;
      if (fair_taken == 2'b11) fail("both writeback ports allocated in one cycle");
      for (int port = 0; port < 2; port++) begin
        if (fair_taken[port]) begin
          fair_passed[port] = 0;
          if (fair_valid[1-port]) begin
            fair_passed[1-port]++;
            if (fair_passed[1-port] > 1) begin
              fail($sformatf("writeback port %0d waited through two allocations of port %0d",
                             1 - port, port));
            end
          end
          if (fair_valid[1-port] && fair_judged[1-port]) begin
            if (fair_last_contested == port) begin
              fail($sformatf(
                   "writeback port %0d allocated twice in a row while port %0d waited",
                   port,
                   1 - port
                   ));
            end
            if (fair_last_contested < 0 && port != 0) begin
              fail("the victim-buffer port went first at the first meeting after reset");
            end
            fair_contested++;
          end
          if (fair_valid[1-port]) fair_last_contested = port;
          fair_grants[port]++;
        end
      end
      if (fair_req_valid) fair_comp_due[int'(fair_req.id)] = cycle + 4 + int'($urandom_range(40));
    end else begin
      fair_taken = '0;
    end
  end

  task automatic test_wb_fair();
    fair_last_contested = -1;
    fair_contested = 0;
    fair_passed = '{0, 0};
    fair_taken = '0;
    fair_grants = '{0, 0};
    fair_next_line = 0;
    fair_on = 1'b1;
    run_cycles(4000);
    fair_on = 1'b0;
    fair_valid = '0;
    fair_comp_valid = 1'b0;
    $display("wb_fair: %0d contested allocations, %0d and %0d allocations on ports 0 and 1",
             fair_contested, fair_grants[0], fair_grants[1]);
    if (fair_contested < 200) fail("too few contested writeback allocations");
  endtask

  // ===========================================================================
  // Rest of a resent id, on a request tracker of its own
  // ===========================================================================

  localparam int unsigned RestTimeout = 24;

  logic                      rest_sent;
  fab_req_t                  rest_sent_req;
  logic       [FabIdToken:0] rest_busy;
  logic       [FabIdToken:0] rest_gen;
  logic                      rest_resend_valid;
  fab_req_t                  rest_resend;
  logic                      rest_resend_sent;
  logic                      rest_rsp_valid;
  fab_rsp_t                  rest_rsp;
  logic                      rest_rdat_valid;
  fab_rdat_t                 rest_rdat;
  logic       [FabIdToken:0] rest_rsp_take;
  logic       [FabIdToken:0] rest_rdat_take;
  logic                      rest_mshr_rsp_valid;
  logic                      rest_mshr_rdat_valid;
  logic                      rest_wb_comp_valid;
  logic                      rest_token_grant;
  logic                      rest_token_done;
  logic                      rest_fatal_valid;
  fab_id_t                   rest_fatal_id;
  logic                      rest_err_valid;
  err_event_t                rest_err;

  // The tracker registers the answers it takes, so an answer driven in one
  // cycle shows as taken in the next
  assign rest_rsp_take  = u_track_rest.rsp_first_hit;
  assign rest_rdat_take = u_track_rest.rdat_first_hit | u_track_rest.rdat_second_hit;

  stv_fab_track u_track_rest (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .sent_i              (rest_sent),
      .sent_req_i          (rest_sent_req),
      .id_busy_o           (rest_busy),
      .id_gen_o            (rest_gen),
      .resend_valid_o      (rest_resend_valid),
      .resend_o            (rest_resend),
      .resend_sent_i       (rest_resend_sent),
      .rsp_valid_i         (rest_rsp_valid),
      .rsp_i               (rest_rsp),
      .rdat_valid_i        (rest_rdat_valid),
      .rdat_i              (rest_rdat),
      .mshr_rsp_valid_o    (rest_mshr_rsp_valid),
      .mshr_rdat_valid_o   (rest_mshr_rdat_valid),
      .wb_comp_valid_o     (rest_wb_comp_valid),
      .token_grant_o       (rest_token_grant),
      .token_release_done_o(rest_token_done),
      .timeout_i           (16'(RestTimeout)),
      .fatal_valid_o       (rest_fatal_valid),
      .fatal_id_o          (rest_fatal_id),
      .err_valid_o         (rest_err_valid),
      .err_o               (rest_err)
  );

  initial begin
    rest_sent        = 1'b0;
    rest_sent_req    = '0;
    rest_resend_sent = 1'b0;
    rest_rsp_valid   = 1'b0;
    rest_rsp         = '0;
    rest_rdat_valid  = 1'b0;
    rest_rdat        = '0;
  end

  // One request on one id: its original answer is withheld, the resend is
  // answered, and the id must then rest for exactly RestTimeout cycles, or
  // until the withheld answer arrives.
  task automatic rest_round(int id, bit data, int other_after);
    int answered;
    bit resend_gen;
    int limit;

    limit = cycle + 20 * RestTimeout;
    while (rest_busy[id] && cycle < limit) one_cycle();
    if (rest_busy[id]) begin
      fail($sformatf("id %0d stays busy before its request", id));
      return;
    end

    // New request
    rest_sent_req      = '0;
    rest_sent_req.op   = data ? REQ_RD_SHARED : REQ_WB_FULL;
    rest_sent_req.id   = fab_id_t'(id);
    rest_sent_req.gen  = rest_gen[id];
    rest_sent_req.addr = line_addr_t'(32'h0005_0000 + id);
    rest_sent          = 1'b1;
    one_cycle();
    rest_sent = 1'b0;

    // Resend at the timeout
    while (!(rest_resend_valid && int'(rest_resend.id) == id) && cycle < limit) one_cycle();
    if (!(rest_resend_valid && int'(rest_resend.id) == id)) begin
      fail($sformatf("id %0d was never resent", id));
      return;
    end
    resend_gen       = rest_resend.gen;
    rest_resend_sent = 1'b1;
    one_cycle();
    rest_resend_sent = 1'b0;
    run_cycles(1 + int'($urandom_range(4)));

    // Answer of the resend generation, taken in the cycle after it is driven
    answered = cycle + 1;
    if (data) begin
      rest_rdat_valid = 1'b1;
      rest_rdat       = '0;
      rest_rdat.id    = fab_id_t'(id);
      rest_rdat.gen   = resend_gen;
      rest_rdat.beat  = 1'b0;
      one_cycle();
      if (rest_rdat_take == '0) fail($sformatf("id %0d did not take the answer to its resend", id));
      rest_rdat.beat = 1'b1;
      one_cycle();
      rest_rdat_valid = 1'b0;
    end else begin
      rest_rsp_valid = 1'b1;
      rest_rsp       = '0;
      rest_rsp.op    = RSP_COMP;
      rest_rsp.id    = fab_id_t'(id);
      rest_rsp.gen   = resend_gen;
      one_cycle();
      rest_rsp_valid = 1'b0;
      if (rest_rsp_take == '0) fail($sformatf("id %0d did not take the answer to its resend", id));
    end

    // The id rests for one timeout period after the answer, or until the
    // other answer arrives
    while (cycle <= answered + RestTimeout) begin
      if (!rest_busy[id]) begin
        fail($sformatf(
             "id %0d free %0d cycles after its resend took an answer, rest of %0d expected",
             id,
             cycle - answered,
             RestTimeout
             ));
        return;
      end
      if (other_after > 0 && cycle + 1 >= answered + other_after) begin
        if (data) begin
          rest_rdat_valid = 1'b1;
          rest_rdat.gen   = !resend_gen;
          rest_rdat.beat  = 1'b0;
          one_cycle();
          if (rest_rdat_take) fail($sformatf("id %0d took the withheld answer", id));
          rest_rdat.beat = 1'b1;
          one_cycle();
          rest_rdat_valid = 1'b0;
          if (rest_rdat_take) fail($sformatf("id %0d took the withheld answer", id));
        end else begin
          rest_rsp_valid = 1'b1;
          rest_rsp.gen   = !resend_gen;
          one_cycle();
          rest_rsp_valid = 1'b0;
          if (rest_rsp_take) fail($sformatf("id %0d took the withheld answer", id));
        end
        one_cycle();
        if (rest_busy[id]) begin
          fail($sformatf("id %0d still rests after the other answer arrived", id));
        end
        return;
      end
      one_cycle();
    end
    if (rest_busy[id]) begin
      fail($sformatf(
           "id %0d still busy %0d cycles after its resend took an answer, rest of %0d",
           id,
           cycle - answered,
           RestTimeout
           ));
    end
  endtask

  // A dataless answer is taken only when the request can receive it
  task automatic rest_fit(int id, fab_req_op_e op, fab_rsp_op_e wrong, fab_rsp_op_e right);
    while (rest_busy[id]) one_cycle();
    rest_sent_req      = '0;
    rest_sent_req.op   = op;
    rest_sent_req.id   = fab_id_t'(id);
    rest_sent_req.gen  = rest_gen[id];
    rest_sent_req.addr = line_addr_t'(32'h0006_0000 + id);
    rest_sent          = 1'b1;
    one_cycle();
    rest_sent      = 1'b0;
    rest_rsp_valid = 1'b1;
    rest_rsp       = '0;
    rest_rsp.op    = wrong;
    rest_rsp.id    = fab_id_t'(id);
    rest_rsp.gen   = rest_gen[id];
    one_cycle();
    if (rest_rsp_take) fail($sformatf("id %0d took answer %s to %s", id, wrong.name(), op.name()));
    rest_rsp.op = right;
    one_cycle();
    rest_rsp_valid = 1'b0;
    if (!rest_rsp_take) begin
      fail($sformatf("id %0d did not take answer %s to %s", id, right.name(), op.name()));
    end
  endtask

  task automatic test_id_rest();
    int rounds;
    rounds = 0;
    run_cycles(2);
    for (int round = 0; round < 24; round++) begin
      bit data;
      int other;
      data  = round[0];
      other = round[1] ? 1 + int'($urandom_range(RestTimeout - 2)) : 0;
      rest_round(round[2] ? 20 : 3, data, other);
      rounds++;
    end
    rest_fit(5, REQ_UPGRADE, RSP_COMP, RSP_GRANT_E);
    rest_fit(6, REQ_RD_SHARED, RSP_GRANT_E, RSP_RETRY);
    rest_fit(21, REQ_WB_FULL, RSP_GRANT_E, RSP_COMP);
    $display("id_rest: %0d rounds", rounds);
  endtask

  // ===========================================================================
  // Resent ids in the unit traffic
  // ===========================================================================

  typedef struct {
    bit resent;
    bit gen;
    int taken;
    bit other;
  } id_watch_t;

  id_watch_t id_watch[FabIdToken+1];

  function automatic void id_answer(int id, bit gen);
    if (id > FabIdToken || !id_watch[id].resent) return;
    if (id_watch[id].taken < 0) begin
      id_watch[id].taken = cycle;
      id_watch[id].gen   = gen;
    end else if (gen != id_watch[id].gen) begin
      id_watch[id].other = 1'b1;
    end
  endfunction

  // No new request on a resent id within one timeout period of its answer,
  // while the other answer is still out
  function automatic void check_id_rest();
    if (!rst_n) begin
      foreach (id_watch[id]) id_watch[id] = '{resent: 1'b0, gen: 1'b0, taken: -1, other: 1'b0};
      return;
    end
    if (fab_rsp_valid) id_answer(int'(fab_rsp.id), fab_rsp.gen);
    if (fab_rdat_valid) id_answer(int'(fab_rdat.id), fab_rdat.gen);
    if (fab_req_valid && fab_req.op != REQ_COMP_ACK && int'(fab_req.id) <= FabIdToken) begin
      int id = int'(fab_req.id);
      if (fab_req.resend) begin
        id_watch[id] = '{resent: 1'b1, gen: 1'b0, taken: -1, other: 1'b0};
      end else begin
        if (id_watch[id].resent && id_watch[id].taken >= 0 && !id_watch[id].other &&
            cycle < id_watch[id].taken + timeout) begin
          fail($sformatf(
               "id %0d used again %0d cycles after its resend took an answer",
               id,
               cycle - id_watch[id].taken
               ));
        end
        id_watch[id] = '{resent: 1'b0, gen: 1'b0, taken: -1, other: 1'b0};
      end
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    debug_on = $value$plusargs("debug_line=%h", debug_line);
    if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = 0;
    void'($urandom(seed));

    p_load = 300;
    p_store = 100;
    p_hit_write = 300;
    p_tracked_store = 0;
    p_poison = 0;
    p_excl = 300;
    p_fill_poison = 20;
    p_victim_drop = 50;
    line_latency = 0;
    p_retry = 50;
    p_drop = 0;
    p_flash = 0;
    p_ready = 800;
    p_credit = 500;
    home_latency = 40;
    timeout = 4000;
    drops_left = 0;
    stimulus_on = 1'b0;

    if (test_name == "timeout" || test_name == "rest_new_miss") timeout = 200;
    if (test_name == "rest_new_miss") p_retry = 0;
    if (test_name == "random_tx") begin
      p_flash = 5;
      p_tracked_store = 500;
      p_poison = 30;
    end
    // Install rate with ready neighbours and an 8-cycle line read and write
    if (test_name == "random_rate") begin
      p_load = 600;
      p_retry = 0;
      p_ready = 1000;
      p_credit = 1000;
      p_victim_drop = 0;
      line_latency = 8;
    end
    if (test_name == "random_vb") begin
      p_flash = 1;
      p_store = 400;
      p_tracked_store = 900;
      p_poison = 100;
    end

    reset_all();

    unique case (test_name)
      "random", "random_tx", "random_vb", "random_rate": test_random();
      "coalesce": test_coalesce();
      "full": test_full();
      "store_join": test_store_join();
      "upgrade_data": test_upgrade_data();
      "wb_wait": test_wb_wait();
      "wb_poll_busy": test_wb_poll_busy();
      "wb_poll_rotate": test_wb_poll_rotate();
      "reset_start": test_reset_start();
      "upgrade_lost": test_upgrade_lost();
      "tracked": test_tracked();
      "retry": test_retry();
      "timeout": test_timeout();
      "resend": test_resend();
      "reset": test_reset();
      "wb_fair": test_wb_fair();
      "id_rest": test_id_rest();
      "rest_new_miss": test_rest_new_miss();
      "upgrade_meets_invalidate": test_upgrade_meets_invalidate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (loads.size() != 0) fail($sformatf("%0d loads never woken", loads.size()));
    if (parked.size() != 0) fail($sformatf("%0d stores still parked", parked.size()));
    if (line_busy.size() != 0) fail($sformatf("%0d lines without COMP_ACK", line_busy.size()));
    foreach (line_busy[addr]) $display("busy line %h id %0d", addr, line_busy[addr]);
    foreach (parked[i])
    $display("parked store thread %0d line %h", parked[i].thread, parked[i].line);
    foreach (wb_expect_addr[id])
    $display("open writeback id %0d line %h beats %0d", id, wb_expect_addr[id], wb_beats[id]);
    if (wb_expect_addr.size() != 0) fail("writebacks without COMP");
    if (copy_pending) fail("clean copy never finished");
    if (stimulus_on == 1'b0 && cycles > 0 && test_name.substr(
            0, 5
        ) == "random" && (snoop_lookups == 0 || snoop_beats == 0)) begin
      fail("no snoop traffic");
    end
    $display("%s: %0d snoop lookups, %0d snoop reads, %0d snoop data beats", test_name,
             snoop_lookups, snoop_reads, snoop_beats);
    $display("%s: %0d tokens granted, %0d released, %0d snoop responses", test_name,
             tokens_granted, tokens_released, srsp_sent);
    $display("%s: %0d copies, %0d swap-backs, %0d ECC aborts", test_name, copies_done, swaps_done,
             ecc_aborts);
    if (debug_on) foreach (state_cycles[i]) $display("state %0d: %0d", i, state_cycles[i]);
    if (installs_done != 0) begin
      $display("%s: %0d installs, %0d busy sequencer cycles per install, %0d cycles with two",
               test_name, installs_done, install_busy_cycles / installs_done,
               install_overlap_cycles);
    end
    // Installs overlap when fills arrive faster than one install completes
    if (test_name == "random_rate" && install_overlap_cycles == 0) begin
      fail("no two installs were ever under way at once");
    end

    $display(
        "%s: %0d loads, %0d requests, %0d retries, %0d writebacks, %0d dirty and %0d written evictions",
        test_name, loads_accepted, requests_sent, retries_sent, writebacks, evictions_dirty,
        evictions_written);
    if (errors == 0) begin
      $display("PASS tb_mshr %s seed %0d", test_name, seed);
    end else begin
      $display("FAIL tb_mshr %s seed %0d: %0d errors", test_name, seed, errors);
    end
    $finish;
  end

endmodule
