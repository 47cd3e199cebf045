// =============================================================================
// stv_pkg.sv : Silverton-HTM configuration, ports and shared types
// =============================================================================

package stv_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned Sets;
    int unsigned Ways;
    int unsigned Mshrs;
    int unsigned MshrTargets;
    int unsigned InstallEntries;
    int unsigned VictimEntries;
    int unsigned SigBits;
    int unsigned StoreQueueDepth;
    int unsigned StoreBufferEntries;
    int unsigned WbEntries;
    int unsigned SnoopQueueDepth;
    int unsigned MaxDepth;
    int unsigned ConstrainedLines;
    int unsigned EscalateAborts;
    int unsigned RetryWindow;
  } stv_cfg_t;

  localparam stv_cfg_t StvDefaultCfg = '{
      Sets              : 128,
      Ways              : 8,
      Mshrs             : 16,
      MshrTargets       : 4,
      InstallEntries    : 2,
      VictimEntries     : 32,
      SigBits           : 1024,
      StoreQueueDepth   : 4,
      StoreBufferEntries: 8,
      WbEntries         : 16,
      SnoopQueueDepth   : 4,
      MaxDepth          : 15,
      ConstrainedLines  : 32,
      EscalateAborts    : 4,
      RetryWindow       : 2048
  };

  // The formal and layout builds select these, the default build does not
  // verilator lint_off UNUSEDPARAM

  // Small configuration for proofs at 2 sets and 2 ways
  localparam stv_cfg_t StvFormalCfg = '{
      Sets              : 2,
      Ways              : 2,
      Mshrs             : 2,
      MshrTargets       : 2,
      InstallEntries    : 1,
      VictimEntries     : 2,
      SigBits           : 64,
      StoreQueueDepth   : 2,
      StoreBufferEntries: 2,
      WbEntries         : 2,
      SnoopQueueDepth   : 2,
      MaxDepth          : 3,
      ConstrainedLines  : 4,
      EscalateAborts    : 2,
      RetryWindow       : 16
  };

  // Reduced configuration for layout
  localparam stv_cfg_t StvLayoutCfg = '{
      Sets              : 16,
      Ways              : 4,
      Mshrs             : 4,
      MshrTargets       : 2,
      InstallEntries    : 2,
      VictimEntries     : 4,
      SigBits           : 256,
      StoreQueueDepth   : 4,
      StoreBufferEntries: 4,
      WbEntries         : 4,
      SnoopQueueDepth   : 4,
      MaxDepth          : 15,
      ConstrainedLines  : 32,
      EscalateAborts    : 4,
      RetryWindow       : 2048
  };

  // verilator lint_on UNUSEDPARAM

  // Configuration of the top level: the layout build defines STV_LAYOUT
`ifdef STV_LAYOUT
  localparam stv_cfg_t StvBuildCfg = StvLayoutCfg;
`else
  localparam stv_cfg_t StvBuildCfg = StvDefaultCfg;
`endif

  // ===========================================================================
  // Derived sizes
  // ===========================================================================

  // Each function reads only the fields it needs
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned set_bits(stv_cfg_t cfg);
    return $clog2(cfg.Sets);
  endfunction

  function automatic int unsigned way_bits(stv_cfg_t cfg);
    return $clog2(cfg.Ways);
  endfunction

  // A bank row holds one word of each way of two sets (set bit 0 selects the bank half)
  function automatic int unsigned row_bits(stv_cfg_t cfg);
    return $clog2(cfg.Sets * cfg.Ways / 2);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Fixed geometry
  // ===========================================================================

  localparam int unsigned PaddrBits = 44;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned OffsetBits = 6;
  localparam int unsigned LineAddrBits = PaddrBits - OffsetBits;
  localparam int unsigned WordBits = 64;
  localparam int unsigned CodeBits = 72;
  localparam int unsigned LineWords = LineBytes / 8;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned Banks = 16;
  localparam int unsigned BankBits = 4;
  localparam int unsigned Threads = 2;
  localparam int unsigned FabDataBits = 256;
  localparam int unsigned FabBeatWords = FabDataBits / WordBits;
  localparam int unsigned LoadIdBits = 6;
  localparam int unsigned FabIdBits = 6;
  localparam int unsigned SnoopIdBits = 6;
  localparam int unsigned DepthBits = 4;
  localparam int unsigned SeqBits = 8;
  localparam int unsigned SetBitsMax = 7;
  localparam int unsigned WayBitsMax = 3;
  localparam int unsigned ApbAddrBits = 12;

  // Fabric transaction id ranges
  localparam int unsigned FabIdMshrBase = 0;
  localparam int unsigned FabIdWbBase = 16;
  localparam int unsigned FabIdToken = 32;

  typedef logic [PaddrBits-1:0] paddr_t;
  typedef logic [LineAddrBits-1:0] line_addr_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [CodeBits-1:0] code_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineWords-1:0] line_mask_t;
  typedef logic [LoadIdBits-1:0] load_id_t;
  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [DepthBits-1:0] depth_t;
  typedef logic [SetBitsMax-1:0] set_t;
  typedef logic [WayBitsMax-1:0] way_t;
  typedef logic [FabIdBits-1:0] fab_id_t;
  typedef logic [SnoopIdBits-1:0] snoop_id_t;
  typedef logic thread_t;

  // ===========================================================================
  // Core port
  // ===========================================================================

  typedef enum logic [1:0] {
    SIZE_1 = 2'd0,
    SIZE_2 = 2'd1,
    SIZE_4 = 2'd2,
    SIZE_8 = 2'd3
  } access_size_e;

  typedef enum logic [2:0] {
    LD_OK      = 3'd0,
    LD_REPLAY  = 3'd1,
    LD_POISON  = 3'd2,
    LD_ABORTED = 3'd3,
    LD_ERROR   = 3'd4
  } load_status_e;

  typedef enum logic [2:0] {
    OP_ST        = 3'd0,
    OP_TXBEGIN   = 3'd1,
    OP_TXEND     = 3'd2,
    OP_TXABORT   = 3'd3,
    OP_TXSUSPEND = 3'd4,
    OP_TXRESUME  = 3'd5,
    OP_TXSTAT    = 3'd6
  } store_op_e;

  typedef enum logic [0:0] {
    TX_OK      = 1'b0,
    TX_ABORTED = 1'b1
  } tx_status_e;

  // Highest priority first, as recorded when causes meet in one cycle
  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_TXS_PARITY    = 4'd1,
    CAUSE_ECC           = 4'd2,
    CAUSE_FABRIC        = 4'd3,
    CAUSE_CONFLICT_EXT  = 4'd4,
    CAUSE_CONFLICT_SIB  = 4'd5,
    CAUSE_CONFLICT_SELF = 4'd6,
    CAUSE_CAPACITY      = 4'd7,
    CAUSE_NEST_OVERFLOW = 4'd8,
    CAUSE_EXPLICIT      = 4'd9
  } abort_cause_e;

  typedef enum logic [1:0] {
    RETRY_NONE  = 2'd0,
    RETRY_NOW   = 2'd1,
    RETRY_TOKEN = 2'd2
  } retry_hint_e;

  typedef struct packed {
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
  } load_req_t;

  typedef struct packed {
    thread_t      thread;
    load_id_t     id;
    word_t        data;
    load_status_e status;
  } load_rsp_t;

  typedef struct packed {
    thread_t    thread;
    store_op_e  op;
    paddr_t     addr;
    word_t      data;
    logic [7:0] mask;
    logic       constrained;
    logic [7:0] code;
  } store_req_t;

  typedef struct packed {
    thread_t      thread;
    store_op_e    op;
    tx_status_e   status;
    depth_t       depth;
    abort_cause_e cause;
    logic [7:0]   code;
    logic         conflict_valid;
    paddr_t       conflict_addr;
    retry_hint_e  retry;
  } tx_rsp_t;

  typedef struct packed {
    thread_t      thread;
    abort_cause_e cause;
  } abort_note_t;

  // ===========================================================================
  // Fabric port
  // ===========================================================================

  typedef enum logic [3:0] {
    REQ_RD_SHARED      = 4'd0,
    REQ_RD_UNIQUE      = 4'd1,
    REQ_UPGRADE        = 4'd2,
    REQ_WB_FULL        = 4'd3,
    REQ_WB_KEEP_EXCL   = 4'd4,
    REQ_WB_KEEP_SHARED = 4'd5,
    REQ_TOKEN_ACQ      = 4'd6,
    REQ_TOKEN_REL      = 4'd7,
    REQ_COMP_ACK       = 4'd8
  } fab_req_op_e;

  typedef enum logic [1:0] {
    RSP_GRANT_E = 2'd0,
    RSP_COMP    = 2'd1,
    RSP_RETRY   = 2'd2
  } fab_rsp_op_e;

  typedef enum logic [0:0] {
    SNP_SHARED = 1'b0,
    SNP_INV    = 1'b1
  } fab_snp_op_e;

  typedef enum logic [1:0] {
    SRSP_ACK      = 2'd0,
    SRSP_ACK_DATA = 2'd1,
    SRSP_RETRY    = 2'd2
  } fab_srsp_op_e;

  typedef struct packed {
    fab_req_op_e op;
    fab_id_t     id;
    logic        gen;
    logic        resend;
    line_addr_t  addr;
  } fab_req_t;

  // Outgoing line data: writebacks (by request id) and snoop data (by snoop id)
  typedef struct packed {
    logic                    snoop;
    fab_id_t                 id;
    logic                    beat;
    logic [FabDataBits-1:0]  data;
    logic [FabBeatWords-1:0] poison;
  } fab_wdat_t;

  typedef struct packed {
    fab_snp_op_e op;
    snoop_id_t   id;
    line_addr_t  addr;
  } fab_snp_t;

  typedef struct packed {
    fab_srsp_op_e op;
    snoop_id_t    id;
  } fab_srsp_t;

  // Dataless answers; a grant with data arrives on RDAT only
  typedef struct packed {
    fab_rsp_op_e op;
    fab_id_t     id;
    logic        gen;
  } fab_rsp_t;

  typedef struct packed {
    fab_id_t                 id;
    logic                    gen;
    logic                    exclusive;
    logic                    beat;
    logic [FabDataBits-1:0]  data;
    logic [FabBeatWords-1:0] poison;
  } fab_rdat_t;

  // ===========================================================================
  // APB
  // ===========================================================================

  typedef struct packed {
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [ApbAddrBits-1:0] paddr;
    logic [31:0]            pwdata;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // ===========================================================================
  // Internal: thread state and TX operations
  // ===========================================================================

  // A conflict against a thread with escalated set and window_closed clear is
  // held off (RETRY, REPLAY or park) instead of aborting it.
  typedef struct packed {
    logic   active;
    logic   suspended;
    logic   doomed;
    logic   constrained;
    logic   escalated;
    logic   window_open;
    logic   window_closed;
    depth_t depth;
    seq_t   seq;
  } thread_state_t;

  typedef struct packed {
    thread_t    thread;
    store_op_e  op;
    logic       constrained;
    logic [7:0] code;
  } txop_req_t;

  typedef struct packed {
    thread_t      thread;
    seq_t         seq;
    abort_cause_e cause;
    logic         signature;
    logic         addr_valid;
    line_addr_t   addr;
  } abort_req_t;

  // One flash per thread per cycle; rollback (abort) wins over commit
  typedef struct packed {
    logic [Threads-1:0] commit;
    logic [Threads-1:0] rollback;
  } flash_t;

  // ===========================================================================
  // Internal: port indices
  // ===========================================================================

  // Lookup ports of the tag and state arrays, victim buffer and signatures
  localparam int unsigned LookupLd0     = 0;
  localparam int unsigned LookupLd1     = 1;
  localparam int unsigned LookupSt      = 2;
  localparam int unsigned LookupSnp     = 3;
  localparam int unsigned LookupPorts   = 4;

  // Line state update ports
  localparam int unsigned UpdateLd0     = 0;
  localparam int unsigned UpdateLd1     = 1;
  localparam int unsigned UpdateSt      = 2;
  localparam int unsigned UpdateSnp     = 3;
  localparam int unsigned UpdateMshr    = 4;
  localparam int unsigned UpdateData    = 5;
  localparam int unsigned UpdatePorts   = 6;

  // Abort request sources
  localparam int unsigned AbortLd0      = 0;
  localparam int unsigned AbortLd1      = 1;
  localparam int unsigned AbortSt       = 2;
  localparam int unsigned AbortSnp      = 3;
  localparam int unsigned AbortMshr     = 4;
  localparam int unsigned AbortData     = 5;
  localparam int unsigned AbortSig      = 6;
  localparam int unsigned AbortSources  = 7;

  // Error event sources
  localparam int unsigned ErrSrcTag     = 0;
  localparam int unsigned ErrSrcData    = 1;
  localparam int unsigned ErrSrcTxs     = 2;
  localparam int unsigned ErrSrcSig     = 3;
  localparam int unsigned ErrSrcMshr    = 4;
  localparam int unsigned ErrSrcWb      = 5;
  localparam int unsigned ErrSrcFab     = 6;
  localparam int unsigned ErrSources    = 7;

  // In-flight core accesses seen by the snoop lookup
  localparam int unsigned InflightLd0T1 = 0;
  localparam int unsigned InflightLd0T2 = 1;
  localparam int unsigned InflightLd1T1 = 2;
  localparam int unsigned InflightLd1T2 = 3;
  localparam int unsigned InflightStS1  = 4;
  localparam int unsigned InflightStS2  = 5;
  localparam int unsigned InflightSlots = 6;

  // Interlocked lines published by one unit. The MSHR unit drives slots 0
  // to 3, and the top level puts the scrubber's lock into the last slot.
  localparam int unsigned LockSlots     = 5;
  localparam int unsigned LockSlotCopy  = 1;
  localparam int unsigned LockSlotScrub = 4;

  // Copy-pending lines: two waiting copy requests and the copy under way
  localparam int unsigned CopyKeepSlots = 3;

  // Line data read ports of the data array
  localparam int unsigned LineReadMshr  = 0;
  localparam int unsigned LineReadSnp   = 1;
  localparam int unsigned LineReadPorts = 2;

  // Victim buffer data read ports (each read frees its entry)
  localparam int unsigned VbReadMshr    = 0;
  localparam int unsigned VbReadSnp     = 1;
  localparam int unsigned VbReadPorts   = 2;

  // Miss searches of the writeback and victim buffers
  localparam int unsigned SearchLd0     = 0;
  localparam int unsigned SearchLd1     = 1;
  localparam int unsigned SearchSt      = 2;
  localparam int unsigned SearchPoll    = 3;
  localparam int unsigned SearchPorts   = 4;

  // ===========================================================================
  // Internal: line state
  // ===========================================================================

  // error is the sticky mark of a line whose data must leave poisoned
  typedef struct packed {
    logic               valid;
    logic               dirty;
    logic               excl;
    logic               error;
    logic [Threads-1:0] rd;
    logic [Threads-1:0] wr;
  } line_state_t;

  typedef struct packed {line_addr_t addr;} lookup_req_t;

  typedef struct packed {
    logic        hit;
    way_t        way;
    line_state_t state;
    logic        tag_error;
    logic        state_error;
  } lookup_rsp_t;

  typedef enum logic [2:0] {
    UPD_SET_READ   = 3'd0,
    UPD_SET_WRITE  = 3'd1,
    UPD_CLEAN      = 3'd2,
    UPD_DOWNGRADE  = 3'd3,
    UPD_INVALIDATE = 3'd4,
    UPD_INSTALL    = 3'd5,
    UPD_UPGRADE    = 3'd6
  } line_update_e;

  typedef struct packed {
    line_update_e       kind;
    set_t               set;
    way_t               way;
    thread_t            thread;
    line_addr_t         addr;
    logic               excl;
    logic               dirty;
    logic [Threads-1:0] rd;
    logic [Threads-1:0] wr;
  } line_update_t;

  // A forced request names its way, for the flush of an error-marked line. The
  // held ways are those a clean copy holds in the set.
  typedef struct packed {
    set_t                         set;
    way_t                         way;
    logic                         forced;
    logic [(1 << WayBitsMax)-1:0] held;
  } victim_req_t;

  typedef struct packed {
    way_t        way;
    line_state_t state;
    line_addr_t  addr;
  } victim_rsp_t;

  // ===========================================================================
  // Internal: data array
  // ===========================================================================

  typedef enum logic [1:0] {
    LINE_RD_EVICT = 2'd0,
    LINE_RD_COPY  = 2'd1,
    LINE_RD_SNOOP = 2'd2
  } line_read_e;

  typedef struct packed {
    line_read_e kind;
    set_t       set;
    way_t       way;
    line_addr_t addr;
  } line_read_req_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t poison;
    line_mask_t corrected;
  } line_read_rsp_t;

  typedef struct packed {
    set_t       set;
    way_t       way;
    line_addr_t addr;
    line_data_t data;
    line_mask_t poison;
  } line_write_req_t;

  // ===========================================================================
  // Internal: misses
  // ===========================================================================

  typedef enum logic [1:0] {
    PORT_LD0 = 2'd0,
    PORT_LD1 = 2'd1,
    PORT_ST  = 2'd2
  } pipe_port_e;

  typedef struct packed {
    pipe_port_e   port;
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    logic         store;
    logic         upgrade;
    logic         victim_buffer;
    logic         tracked;
    seq_t         seq;
  } miss_req_t;

  typedef enum logic [1:0] {
    MISS_ACCEPT = 2'd0,
    MISS_FULL   = 2'd1,
    MISS_WAIT   = 2'd2
  } miss_result_e;

  // A filled load target issued again through its load pipe
  typedef struct packed {
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    logic         tracked;
    seq_t         seq;
    logic         error;
  } load_wake_t;

  typedef struct packed {
    set_t       set;
    way_t       way;
    line_addr_t addr;
  } copy_req_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } line_lock_t;

  typedef struct packed {
    logic valid;
    set_t set;
  } set_lock_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    thread_t    thread;
    logic       tracked;
    logic       store;
  } inflight_t;

  // waiting marks an entry that stays out of the banks until its line's
  // clean copy has read the line
  typedef struct packed {
    logic valid;
    logic waiting;
    set_t set;
    way_t way;
  } sdb_slot_t;

  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } copy_keep_t;

  // ===========================================================================
  // Internal: writeback buffer and victim buffer
  // ===========================================================================

  typedef enum logic [1:0] {
    WB_KIND_FULL        = 2'd0,
    WB_KIND_KEEP_EXCL   = 2'd1,
    WB_KIND_KEEP_SHARED = 2'd2
  } wb_kind_e;

  typedef struct packed {
    wb_kind_e   kind;
    line_addr_t addr;
    line_data_t data;
    line_mask_t poison;
  } wb_alloc_t;

  typedef struct packed {
    logic       hit;
    logic       data_valid;
    line_data_t data;
    line_mask_t poison;
  } wb_search_rsp_t;

  typedef struct packed {
    thread_t    owner;
    line_addr_t addr;
    line_data_t data;
    line_mask_t poison;
  } vb_insert_t;

  typedef struct packed {
    logic    hit;
    thread_t owner;
    logic    committed;
  } vb_lookup_rsp_t;

  typedef struct packed {
    logic [Threads-1:0] thread;
    line_addr_t         addr;
  } sig_insert_t;

  // ===========================================================================
  // Internal: RAS events
  // ===========================================================================

  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_DATA_CE      = 4'd1,
    ERR_DATA_UE      = 4'd2,
    ERR_DATA_POISON  = 4'd3,
    ERR_TAG_PARITY   = 4'd4,
    ERR_TAG_FATAL    = 4'd5,
    ERR_STATE_PARITY = 4'd6,
    ERR_SIG_PARITY   = 4'd7,
    ERR_FAB_TIMEOUT  = 4'd8,
    ERR_FAB_FATAL    = 4'd9,
    ERR_VB_UE        = 4'd10,
    ERR_WB_UE        = 4'd11
  } err_class_e;

  typedef enum logic [2:0] {
    UNIT_REQ  = 3'd0,
    UNIT_TAG  = 3'd1,
    UNIT_DATA = 3'd2,
    UNIT_TXS  = 3'd3,
    UNIT_SIG  = 3'd4,
    UNIT_MSHR = 3'd5,
    UNIT_WB   = 3'd6,
    UNIT_FAB  = 3'd7
  } err_unit_e;

  typedef struct packed {
    err_class_e cls;
    err_unit_e  unit;
    logic       addr_valid;
    paddr_t     addr;
    logic [7:0] syndrome;
    set_t       set;
    way_t       way;
  } err_event_t;

  typedef enum logic [2:0] {
    INJ_NONE  = 3'd0,
    INJ_DATA  = 3'd1,
    INJ_TAG   = 3'd2,
    INJ_STATE = 3'd3,
    INJ_SIG   = 3'd4,
    INJ_VB    = 3'd5
  } inject_target_e;

  localparam int unsigned InjectTargets = 6;

  typedef struct packed {
    inject_target_e target;
    logic [3:0]     copies;
    logic [1:0]     bits;
    logic [6:0]     pos0;
    logic [6:0]     pos1;
  } inject_cmd_t;

  typedef struct packed {
    logic [15:0] scrub_interval;
    logic        scrub_enable;
    logic [15:0] fab_timeout;
  } ras_ctrl_t;

  // Transactional events counted by the register block
  typedef struct packed {
    logic [Threads-1:0] commit;
    logic [Threads-1:0] aborted;
    abort_cause_e       cause0;
    abort_cause_e       cause1;
    logic [Threads-1:0] signature_abort;
    logic               token_acquired;
    logic               retry_sent;
  } tm_event_t;

endpackage
