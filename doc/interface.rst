..
   ============================================================================
   interface.rst : Silverton-HTM port and register specification
   ============================================================================

#####################################
Silverton-HTM L1 Data Cache Interface
#####################################

1 Design
========

Silverton-HTM is the L1 data cache of one core with two hardware threads. It
holds 64 KiB in 128 sets of 8 ways with 64-byte lines and keeps the lines
coherent with a home node through a MESI fabric port. Each thread can run a
hardware transaction, whose read set and write set are tracked per line. Read
lines that leave the cache are kept in a 1,024-bit signature per thread, and
written lines that leave it are kept in a 32-line victim buffer. A conflicting
snoop or sibling access aborts the transaction that holds the line
(requester wins). A constrained transaction that keeps failing acquires a
system-wide escalation token, after which conflicting snoops are answered
RETRY for a bounded window. Data is protected by SECDED, tags, line state and
signatures by parity, and errors are logged, counted and can be injected
through APB registers. The block has one clock (``clk_i``, 425 MHz) and one
active-low asynchronous reset (``rst_ni``).

Byte order is little-endian throughout. A line address is a 44-bit physical
address with its six offset bits zero, and the fabric carries only its upper
38 bits.

2 Configuration
===============

Every size is taken from one parameter of type ``stv_cfg_t`` in ``stv_pkg``.
Three configurations are defined, and the following table gives their values.
Numbers elsewhere in this document are those of the default configuration.

==================  =============  ===========  ===========  =====================================================
Field               Default        Formal       Layout       Meaning
==================  =============  ===========  ===========  =====================================================
Sets                128            2            16           sets of the cache
Ways                8              2            4            ways per set
Mshrs               16             2            4            miss status holding registers
MshrTargets         4              2            2            load targets per MSHR
InstallEntries      2              1            2            filled lines waiting to be installed
VictimEntries       32             2            4            victim buffer lines
SigBits             1024           64           256          read signature bits per thread
StoreQueueDepth     4              2            4            stores not yet performed, per thread
StoreBufferEntries  8              2            4            performed stores not yet written to a bank
WbEntries           16             2            4            writeback buffer lines
SnoopQueueDepth     4              2            4            snoop queue entries, equal to the snoop credits
MaxDepth            15             3            15           deepest nesting level
ConstrainedLines    32             4            32           distinct lines of a constrained transaction
EscalateAborts      4              2            4            consecutive constrained aborts before escalation
RetryWindow         2048           16           2048         cycles of the RETRY window
==================  =============  ===========  ===========  =====================================================

The geometry that does not change with the configuration is given in the
following table.

==================  ==========  ============================================================
Constant            Value       Meaning
==================  ==========  ============================================================
PaddrBits           44          physical address bits
LineBytes           64          bytes per line
Banks               16          data banks, selected by address bits [6:3]
Threads             2           hardware threads
FabDataBits         256         bits per fabric data beat, two beats per line
LoadIdBits          6           load identifier bits
FabIdBits           6           fabric transaction id bits
SnoopIdBits         6           snoop id bits
DepthBits           4           nesting depth bits
ApbAddrBits         12          register window of 4 KiB
==================  ==========  ============================================================

In the default configuration the set index is address bits [12:6] and the tag
is bits [43:13].

3 Ports
=======

3.1 Port list
-------------

The ports of ``stv_top`` are listed in the following table. Every channel is a
valid signal and a packed struct. The struct types are type parameters of
``stv_top`` whose defaults are the types of ``stv_pkg``.

===================  ===  ===================  ==================================================
Port                 Dir  Type                 Description
===================  ===  ===================  ==================================================
clk_i                in   logic                clock
rst_ni               in   logic                asynchronous reset, active low
ld_req_valid_i       in   logic [1:0]          load request valid, one per load port
ld_req_ready_o       out  logic [1:0]          load request ready, one per load port
ld_req_i             in   load_req_t [1:0]     load request
ld_rsp_valid_o       out  logic [1:0]          load response valid
ld_rsp_o             out  load_rsp_t [1:0]     load response
st_req_valid_i       in   logic                store or TX operation valid
st_req_ready_o       out  logic [1:0]          store port ready, one per thread
st_req_i             in   store_req_t          store or TX operation
tx_rsp_valid_o       out  logic [1:0]          TX response valid, one per thread
tx_rsp_o             out  tx_rsp_t [1:0]       TX response, one per thread
abort_valid_o        out  logic [1:0]          abort notification valid, one per thread
abort_o              out  abort_note_t [1:0]   abort notification, one per thread
fab_reset_o          out  logic                the L1 is in reset
fab_req_valid_o      out  logic                fabric request valid
fab_req_o            out  fab_req_t            fabric request
fab_req_credit_i     in   logic                request credit returned, one per pulse
fab_wdat_valid_o     out  logic                outgoing data beat valid
fab_wdat_o           out  fab_wdat_t           outgoing data beat
fab_wdat_credit_i    in   logic                data credit returned, one per pulse
fab_srsp_valid_o     out  logic                snoop response valid
fab_srsp_o           out  fab_srsp_t           snoop response
fab_srsp_credit_i    in   logic                snoop response credit returned, one per pulse
fab_snp_valid_i      in   logic                snoop valid
fab_snp_i            in   fab_snp_t            snoop
fab_snp_credit_o     out  logic                snoop credit returned, one per pulse
fab_rsp_valid_i      in   logic                dataless response valid
fab_rsp_i            in   fab_rsp_t            dataless response
fab_rdat_valid_i     in   logic                incoming data beat valid
fab_rdat_i           in   fab_rdat_t           incoming data beat
apb_req_i            in   apb_req_t            APB request signals
apb_rsp_o            out  apb_rsp_t            APB response signals
irq_o                out  logic                interrupt, active high, level
===================  ===  ===================  ==================================================

3.2 Core structs
----------------

In every struct the first field listed is the most significant. The load
request (53 bits) is given in the following table.

=========  ======  =============  ===================================================================
Field      Bits    Type           Meaning
=========  ======  =============  ===================================================================
thread     52      thread_t       issuing thread
id         51:46   load_id_t      load identifier, returned unchanged in the response
addr       45:2    paddr_t        byte address, naturally aligned to the size
size       1:0     access_size_e  SIZE_1 (0), SIZE_2 (1), SIZE_4 (2) or SIZE_8 (3) bytes
=========  ======  =============  ===================================================================

The load response (74 bits) is given in the following table.

=========  ======  =============  ===================================================================
Field      Bits    Type           Meaning
=========  ======  =============  ===================================================================
thread     73      thread_t       thread of the load
id         72:67   load_id_t      load identifier of the request
data       66:3    word_t         loaded value in the low bytes, zero extended, zero unless OK
status     2:0     load_status_e  LD_OK (0), LD_REPLAY (1), LD_POISON (2), LD_ABORTED (3), LD_ERROR (4)
=========  ======  =============  ===================================================================

The store port request (129 bits) carries a store or a TX operation and is
given in the following table.

===========  =======  ===========  =================================================================
Field        Bits     Type         Meaning
===========  =======  ===========  =================================================================
thread       128      thread_t     issuing thread
op           127:125  store_op_e   OP_ST (0), OP_TXBEGIN (1), OP_TXEND (2), OP_TXABORT (3), OP_TXSUSPEND (4), OP_TXRESUME (5), OP_TXSTAT (6)
addr         124:81   paddr_t      store address, bits [2:0] ignored (OP_ST only)
data         80:17    word_t       store data, byte i at bits [8i+7:8i] (OP_ST only)
mask         16:9     logic [7:0]  byte enables, bit i writes byte i of the word, never zero (OP_ST only)
constrained  8        logic        constrained transaction (OP_TXBEGIN only)
code         7:0      logic [7:0]  abort code (OP_TXABORT only)
===========  =======  ===========  =================================================================

Fields that an operation does not use are ignored. The TX response (68 bits)
is given in the following table.

==============  ======  =============  =============================================================
Field           Bits    Type           Meaning
==============  ======  =============  =============================================================
thread          67      thread_t       thread of the operation
op              66:64   store_op_e     operation answered
status          63      tx_status_e    TX_OK (0) or TX_ABORTED (1)
depth           62:59   depth_t        nesting depth after the operation
cause           58:55   abort_cause_e  cause of the last abort of the thread, CAUSE_NONE if none since reset
code            54:47   logic [7:0]    code of the last abort, zero unless its cause is EXPLICIT
conflict_valid  46      logic          conflict_addr is known for the last abort
conflict_addr   45:2    paddr_t        line address of the last abort, zero when conflict_valid is low
retry           1:0     retry_hint_e   RETRY_NONE (0), RETRY_NOW (1) or RETRY_TOKEN (2)
==============  ======  =============  =============================================================

The abort notification (5 bits) is given in the following table.

=========  ======  =============  ===================================================================
Field      Bits    Type           Meaning
=========  ======  =============  ===================================================================
thread     4       thread_t       aborted thread
cause      3:0     abort_cause_e  recorded cause of the abort
=========  ======  =============  ===================================================================

The abort causes are listed in the following table, highest priority first.

=====  ===================  ==================================================================
Value  Name                 Raised by
=====  ===================  ==================================================================
0      CAUSE_NONE           no abort since reset
1      CAUSE_TXS_PARITY     parity error in a line state word or a signature word
2      CAUSE_ECC            uncorrectable or poisoned data read by the transaction or in its write set
3      CAUSE_FABRIC         second fabric timeout of a request the transaction waits for
4      CAUSE_CONFLICT_EXT   snoop
5      CAUSE_CONFLICT_SIB   access of the sibling thread
6      CAUSE_CONFLICT_SELF  untracked store of the same thread
7      CAUSE_CAPACITY       victim buffer full, or the 33rd distinct line of a constrained transaction
8      CAUSE_NEST_OVERFLOW  TXBEGIN at depth 15
9      CAUSE_EXPLICIT       TXABORT
=====  ===================  ==================================================================

3.3 Fabric structs
------------------

The fabric request (50 bits) is given in the following table.

=========  ======  ============  ===================================================================
Field      Bits    Type          Meaning
=========  ======  ============  ===================================================================
op         49:46   fab_req_op_e  request opcode (section 7.3)
id         45:40   fab_id_t      transaction id (section 7.2)
gen        39      logic         generation, flipped on the timeout resend
resend     38      logic         this request is the timeout resend
addr       37:0    line_addr_t   line address bits [43:6], zero for TOKEN_ACQ and TOKEN_REL
=========  ======  ============  ===================================================================

The outgoing data beat (268 bits) is given in the following table.

=========  =======  ===========  ===================================================================
Field      Bits     Type         Meaning
=========  =======  ===========  ===================================================================
snoop      267      logic        1 for snoop data, 0 for writeback data
id         266:261  fab_id_t     writeback request id, or the snoop id
beat       260      logic        0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
data       259:4    256 bits     data, byte k of the beat at bits [8k+7:8k]
poison     3:0      logic [3:0]  bit i marks 64-bit word i of the beat as poisoned
=========  =======  ===========  ===================================================================

The snoop (45 bits) and the snoop response (8 bits) are given in the
following table.

===============  ======  =============  =============================================================
Field            Bits    Type           Meaning
===============  ======  =============  =============================================================
fab_snp_t.op     44      fab_snp_op_e   SNP_SHARED (0) or SNP_INV (1)
fab_snp_t.id     43:38   snoop_id_t     snoop id, chosen by the fabric
fab_snp_t.addr   37:0    line_addr_t    line address bits [43:6]
fab_srsp_t.op    7:6     fab_srsp_op_e  SRSP_ACK (0), SRSP_ACK_DATA (1) or SRSP_RETRY (2)
fab_srsp_t.id    5:0     snoop_id_t     id of the snoop answered
===============  ======  =============  =============================================================

The dataless response (9 bits) and the incoming data beat (269 bits) are
given in the following table.

====================  =======  ============  ===========================================================
Field                 Bits     Type          Meaning
====================  =======  ============  ===========================================================
fab_rsp_t.op          8:7      fab_rsp_op_e  RSP_GRANT_E (0), RSP_COMP (1) or RSP_RETRY (2)
fab_rsp_t.id          6:1      fab_id_t      id of the request answered
fab_rsp_t.gen         0        logic         generation of the request answered
fab_rdat_t.id         268:263  fab_id_t      id of the request answered
fab_rdat_t.gen        262      logic         generation of the request answered
fab_rdat_t.exclusive  261      logic         1 for GRANT_E and 0 for GRANT_S, equal on both beats
fab_rdat_t.beat       260      logic         0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
fab_rdat_t.data       259:4    256 bits      data, byte k of the beat at bits [8k+7:8k]
fab_rdat_t.poison     3:0      logic [3:0]   bit i marks 64-bit word i of the beat as poisoned
====================  =======  ============  ===========================================================

3.4 APB structs
---------------

The APB request (47 bits) and response (34 bits) are given in the following
table. They carry the AMBA APB signals of the same names. PSTRB and PPROT are
not used.

==================  ======  ============================================================
Field               Bits    Meaning
==================  ======  ============================================================
apb_req_t.psel      46      PSEL
apb_req_t.penable   45      PENABLE
apb_req_t.pwrite    44      PWRITE
apb_req_t.paddr     43:32   PADDR, byte offset in the register window
apb_req_t.pwdata    31:0    PWDATA
apb_rsp_t.pready    33      PREADY
apb_rsp_t.prdata    32:1    PRDATA
apb_rsp_t.pslverr   0       PSLVERR
==================  ======  ============================================================

4 Core port
===========

4.1 Handshakes
--------------

A load on port p is accepted in a cycle where ``ld_req_valid_i[p]`` and
``ld_req_ready_o[p]`` are both high. A store or TX operation of thread t is
accepted in a cycle where ``st_req_valid_i`` and ``st_req_ready_o[t]`` are both
high and ``st_req_i.thread`` is t. Either thread may use either load port.
The core may withdraw a request that was not
accepted, and it may present the other thread's operation while one thread's
ready is low. No ready output depends on a valid input or a request payload in
the same cycle. Responses and notifications have no backpressure.

``ld_req_ready_o[p]`` is low only in reset, in a cycle where a load that missed
is issued again through pipe p (section 4.3), and in a cycle where pipe p holds
for a correction (section 4.2). ``st_req_ready_o[t]`` is low only in reset,
while the store queue of thread t is full, and from the cycle after a TX
operation of thread t is accepted up to and including the cycle of its TX
response.

4.2 Load timing
---------------

Pipe p advances in every cycle out of reset except a hold cycle. A load hit
returns its response on the same port three pipe advances after acceptance,
so a load accepted in cycle T returns in T+3 when pipe p does not hold in
between. A hit whose word needs correction returns in T+4, and pipe p holds in
cycle T+3, so the loads accepted in T+1 and T+2 on that port return one cycle
later than they otherwise would. Each accepted load receives exactly one
response, on the port that accepted it.

A load returns the bytes it names in the low bits of ``data``, zero extended.
It sees every store of its own thread accepted in an earlier cycle, and a store
of its own thread accepted in the same cycle is ordered after it. A hit takes
its bytes from the youngest such store that overlaps it, with no added
latency, whether that store still waits in the store queue or has entered the
store data buffer. A load sees a store of the sibling thread once that store
has been performed (section 4.5). A sibling store that enters the store pipe
in the cycle it is accepted is ordered by acceptance, so a load accepted in
any later cycle sees it and a load accepted in the same cycle does not
(section 8). A sibling store that waits in its queue is seen only by loads
accepted after it has been performed.

A load that takes a tracked store from the store queue is itself tracked in
the transaction of that store, because a TX operation waits until the queue
of its thread is empty and no store is accepted while a TX operation of its
thread is pending. A queued store is dropped only when its transaction
aborts, so its bytes have only reached loads of that transaction, and such a
load that responds in or after the cycle of the abort notification returns
LD_ABORTED (section 5.2).

4.3 Misses
----------

A load miss is answered later on the same port with its thread and load id,
after the line has been filled and installed. A thread must not present a
load with a load id that it still has outstanding. A tracked miss sets R when the
line is installed. The cache then issues the load again through pipe p,
holding ``ld_req_ready_o[p]`` low in that cycle, and the response follows
three advances later with any status of section 4.4. A miss to a line that
already has a miss outstanding, or whose fill waits in the install buffer, is
answered after that install and sends no request. A load that joined an
UPGRADE which completes without changing any line (section 8) finds no line
when it is issued again. It misses again, joins the new request of the store
and is answered after that install. A load whose MSHR meets a second fabric
timeout returns LD_ERROR (section 7.6).

An install never chooses as its victim a way that has store data waiting in
the store data buffer, or a way whose line is held by a clean copy that is
under way or waiting to start (section 6.3). When no way of the set is free
of both, the install asks for a victim again until one is released.

A filled line keeps its MSHR, which takes no other miss, until its install has
been given a way. An install that is refused a way, or that waits behind
another install of its set that has its victim, gives its install buffer
entry back when every entry is taken and another filled line waits for one.
Its line returns to its MSHR with its data, loads and stores, and is handed
to the install buffer again in turn. A held line therefore delays only
installs into its own set, and only while that set has no other way to give.

An install whose victim is dirty waits for a writeback entry (section 8) and
keeps its install buffer entry while it waits. Only one victim is read out at
a time, so an install of another set whose dirty or written victim must be
read out also waits, with its entry and its victim interlocked. While both
entries wait in this way, the fills behind them wait as well. These waits are
bounded by the home node's answers to the writebacks in the buffer, because
an entry is freed when its writeback is answered or when the resend of an
unanswered writeback reaches FAB_TIMEOUT (section 7.6).

For a load or store accepted in cycle T that misses, the REQ of the miss is
presented in T+5 at the earliest. One of these cycles is the REQ output flop of
section 7.1, and one is the miss unit's registered placement of the miss,
which keeps the writeback search and the request off the paths of the pipes.
It is later while the L1 holds no REQ
credit, while a COMP_ACK or the request of another miss goes first, and while
the line has a writeback in flight (section 8). While another MSHR waits for a
writeback, a new miss can also wait for its turn to look up the writeback
buffer, because the lookup alternates between new misses and the waiting
MSHRs.

4.4 Load status
---------------

The load statuses are given in the following table.

==========  ==========================================================================================
Status      Returned when
==========  ==========================================================================================
LD_OK       the data is valid
LD_REPLAY   the core must issue the load again, for one of the cases listed below
LD_POISON   the word read is poisoned, or an uncorrectable error was found in a dirty line (section 9.2)
LD_ABORTED  the load is tracked and its transaction has aborted (section 5.2)
LD_ERROR    the load's MSHR failed after the fabric resend (section 7.6)
==========  ==========================================================================================

A hit that takes every byte it names from a store of its thread that has not
been performed (section 4.2) returns LD_OK with those bytes, also when its
word is poisoned in its bank.

A load returns LD_REPLAY in exactly these cases:

1. Port 1 reads the same bank as port 0 in the same cycle and a different
   8-byte word. Port 0 is never replayed for a bank conflict.
2. The load misses and every MSHR is busy, or it would join an MSHR whose
   target list is full.
3. A tag copy read by the load fails parity, or the load is looked up in the
   cycle in which every tag copy is read to repair an entry that failed parity
   in another lookup or in a victim choice. Unless a repair is already under
   way, that read comes two cycles after a failing lookup of a load or a
   store, and four cycles after the acceptance of a snoop whose lookup fails
   when the snoop queue is empty. A load is first looked up in the cycle it is
   accepted, and a store in the cycle it enters the store pipe. The entry is
   rewritten from a copy that passes in the cycle after the read
   (section 9.2).
4. The youngest store of the same thread that has not been performed and
   overlaps the load covers only some of its bytes. When no such store
   overlaps the load, a store of the same thread in the store data buffer
   overlaps some but not all of its bytes. A load that does not hit, and a
   load issued again after its miss (section 4.3), replay when any store of
   the same thread that has not been performed overlaps them, because a
   queued store is forwarded only on a hit and the queue can hold stores
   accepted after a missed load.
5. The load found an uncorrectable error in a clean line, or is an untracked
   load that found one in a write-set line. The line is invalidated and will
   be fetched again.
6. The load requested an abort of the sibling thread (section 5.3).
7. The line is interlocked by a snoop between its lookup and its action, or by
   a clean copy, an eviction or a scrub action in progress (section 8).
8. The load conflicts with the sibling while the sibling holds the escalation
   token inside its RETRY window (section 5.7).
9. The load hits, and its bank is taken in that cycle for a whole-line read
   or an install that has waited, for a store data buffer read or write that
   a load displaced in the cycle before, or for a corrected-word write-back
   or a scrub read that has been refused 8 cycles in a row (section 8).

A replayed load sets no R bit and adds no line to the constrained count,
except in case 5, where an R bit set by the load moves into the signatures
with the invalidated line.

4.5 Stores
----------

A store writes the bytes of ``data`` selected by ``mask`` into the aligned
8-byte word at ``addr``. It is performed when it enters the store data buffer,
which requires its line to be valid and exclusive in the cache. A store that
cannot be performed at once (miss, upgrade, interlock, escalation hold, or a
clean copy while two other copy requests wait) is parked in the store queue of
its thread and performed when the cause ends. A tracked store whose line needs
a clean copy is performed at once as a copy-waiting entry (section 6.3). A store is tracked when its thread is in a transaction and not
suspended. A tracked store sets W for its thread when it is performed. A store
gets no response.

Operations on the store port take effect in program order per thread. A store
or TX operation waits behind every earlier store of its thread that has not
yet been performed. A store parked in its queue is invisible to the sibling
thread and to snoops until it is performed.

The store pipe starts at most one store per cycle, and the two threads share
it. A store is waiting from its acceptance until it enters the pipe, except
while it or an earlier store of its thread is parked. A store is parked from
the cycle in which the pipe parks it. When both threads have a waiting store,
the pipe takes the threads in turn, so a thread with a waiting store is
passed over for at most one cycle. A store accepted in a cycle where no other
store is waiting, and no store of its own thread is parked, enters the pipe
in that cycle.

A store whose miss was taken by an MSHR is run again when that MSHR's install
entry ends for the store's line. The entry ends in the cycle after it writes
the line state (an install or an upgrade), or, for an UPGRADE that completes
without changing any line (a lost UPGRADE, section 8), in the first cycle in
which its COMP_ACK is offered. The store enters the pipe in the cycle after
the end, or one cycle later when the sibling thread's store takes the pipe in
that cycle. Only one entry wakes its stores per cycle. When two entries end
in the same cycle, the stores of one of them are run again one cycle later,
as is a store that joined an entry in the cycle of its line state write. The
store is run again at once if its line was installed or upgraded between its
lookup and its park. Neither the end of an entry for another line nor a wake
that names no line runs it again. The wakes that name no line are given in
the following table.

=================================  ============================================
Wake                               Stores it concerns
=================================  ============================================
An MSHR is free after a refusal    stores whose miss was refused
A clean copy ends or is skipped    stores waiting for a clean copy
A scrub action releases its line   stores parked on the scrubber's interlock
=================================  ============================================

A store parked on an interlock of its line or on an escalation hold (section
5.7) is run again when that cause ends, and no wake event runs it. It enters the
pipe in the cycle after the first cycle after its park in which no interlock
covers its line and the sibling thread is not escalated with its RETRY window
open, or one cycle later when the sibling thread's store takes the pipe in
that cycle. A cause that ends in the store's own S1 or S2 cycle is therefore
seen. A store parked for another cause than these and its own accepted miss
(a refused miss, a clean copy request that waits, or a woken load of the line
ahead of it) is run again by each of the wakes of the table and by the end of
every install entry that had a store miss. A parked store that no wake has run
again enters the pipe 65 cycles after the cycle in which it was parked, or one
cycle later when the sibling thread's store takes the pipe in that cycle.

4.6 TX operations
-----------------

Each TX operation (TXBEGIN, TXEND, TXABORT, TXSUSPEND, TXRESUME, TXSTAT) gets
exactly one response on ``tx_rsp_valid_o[t]``, and the responses of a thread
leave in the order of its operations. The latency of a TX response is not
fixed. An escalating TXBEGIN is answered only once the token is granted. The
operations are defined in section 5.

4.7 Core rules
--------------

The core keeps the following rules, and the L1 relies on them:

1. It presents TXBEGIN, TXEND, TXABORT, TXSUSPEND and TXRESUME and waits
   for the response before presenting the loads that follow them in program
   order, because the L1 decides whether a load is tracked when it accepts
   it (section 5.1).
2. It presents TXEND only after every earlier load of the thread has
   responded.
3. After an abort notification it closes the transaction with TXABORT or with
   TXENDs down to depth 0.

The core also presents only naturally aligned loads and stores with a
non-zero mask.

5 Transactional semantics
=========================

5.1 Thread state
----------------

Each thread has a depth from 0 to 15 and the flags suspended, doomed,
constrained and escalated. The thread is idle at depth 0 and in a transaction
otherwise. An access is tracked when its thread is in a transaction and not
suspended at the time it is accepted. There is no separate transactional load
or store opcode, so a tracked load or OP_ST is the transactional access. Reset leaves both threads idle with
every flag clear.

The effect of each TX operation is given in the following table. The depth
column gives the depth returned in the response.

==============  ==========================  ==============================================================================  ============
Operation       Thread state                Effect                                                                          Status
==============  ==========================  ==============================================================================  ============
TXBEGIN         idle                        starts a transaction at depth 1, constrained if the flag is set (may escalate)  OK
TXBEGIN         depth 1 to 14               pushes one level, the flag is ignored                                           OK
TXBEGIN         depth 15                    aborts with NEST_OVERFLOW, depth stays 15                                       ABORTED
TXEND           depth 2 to 15               pops one level                                                                  OK
TXEND           depth 1                     commits (section 6.1), depth 0                                                  OK
TXEND           idle                        no effect                                                                       OK
TXABORT         in a transaction            aborts with EXPLICIT and the code, ends the transaction, depth 0                ABORTED
TXABORT         idle                        no effect, the last-abort fields are kept                                       OK
TXSUSPEND       in a transaction            sets suspended                                                                  OK
TXRESUME        in a transaction            clears suspended                                                                OK
TXSUSPEND       idle                        no effect                                                                       OK
TXRESUME        idle                        no effect                                                                       OK
TXSTAT          any                         no effect                                                                       OK
==============  ==========================  ==============================================================================  ============

A doomed thread follows the same table with these changes. Every TX operation
returns ABORTED. TXBEGIN still pushes a level below depth 15 and raises no new
cause at depth 15. The outermost TXEND returns ABORTED at depth 0 and
commits nothing. TXABORT ends the transaction without recording a new cause or
sending a notification. The rules of this table also hold while the thread is
suspended, so a TXBEGIN at depth 15 aborts with NEST_OVERFLOW while suspended,
and an outermost TXEND while suspended commits and clears suspended. Ending a
transaction in any way clears suspended, doomed, constrained and escalated.

5.2 Doomed transactions
-----------------------

An abort takes effect at once (section 6.2) and leaves the thread doomed until
the core closes the transaction. While doomed, the thread's tracked loads
return LD_ABORTED, its tracked stores are dropped, and it tracks nothing.
Accesses between TXSUSPEND and TXRESUME are untracked and are performed
normally, doomed or not.

A tracked load returns LD_ABORTED when its response leaves in or after the
cycle in which ``abort_valid_o[t]`` is high for its transaction, except that a
load of a failed MSHR returns LD_ERROR (section 7.6). A tracked load that
responds earlier returns the data of the transaction's own view.

5.3 Conflicts
-------------

Conflicts are detected against thread t's R and W bits, its signature, its
victim buffer entries, and accesses of t that are between lookup and flop
write (section 8). In every case the requester wins and thread t aborts. A
snoop or store then proceeds against the state that the abort left, and a load
that requested the abort returns LD_REPLAY. The rules are given in the
following table.

=================================  ===========================  ===========================
Access                             Line in t's read set         Line in t's write set
=================================  ===========================  ===========================
Sibling load, tracked or not       no conflict                  abort t (CONFLICT_SIB)
Sibling store, tracked or not      abort t (CONFLICT_SIB)       abort t (CONFLICT_SIB)
SNP_SHARED                         no conflict                  abort t (CONFLICT_EXT)
SNP_INV                            abort t (CONFLICT_EXT)       abort t (CONFLICT_EXT)
Own untracked load                 no conflict                  no conflict, speculative data returned
Own untracked store                abort t (CONFLICT_SELF)      abort t (CONFLICT_SELF)
=================================  ===========================  ===========================

A load never takes data from a tracked store of the sibling. A load takes
data from a performed store of its own thread and from a performed untracked
store of the sibling. A conflict is charged to the transaction that held the
line when the conflict was decided. If that transaction has committed or
aborted by the time the abort would take effect, the request is dropped and
the thread's next transaction is unaffected.

The conflict address reported for a CONFLICT cause is the line address of the
access that conflicted.

5.4 Read signatures
-------------------

When a line with R set for a thread leaves the L1 (eviction or invalidation
after an uncorrectable error), it is inserted into the signature of every
thread that had R set on it. A signature hit counts as a read-set hit in the
conflict table. A hit on a line that was never inserted is a false positive,
which aborts the transaction spuriously and is counted (CNT_SIG_HIT0 and
CNT_SIG_HIT1). A conflict is never missed. Commit and abort of a thread clear
its signature.

The signature of SigBits bits is split into four quarters of SigBits/4 bits.
Inserting line address A (bits [43:6], 38 key bits, key bit i being address
bit i+6) sets one bit in each quarter. Hash h (0 to 3) sets bit
``h * SigBits/4 + H3_h(A)``, and a lookup hits when all four bits are set. ``H3_h(A)`` is the XOR, over every
key bit i that is 1, of the low log2(SigBits/4) bits of row ``[h][i]`` of the
table in ``stv_h3_table_pkg``. The rows are produced by splitmix64 seeded with
0x5354_5648_544D_0001, drawn in the order hash 0 key bits 0 to 43, then hash 1,
and so on. A draw whose low 8 bits are zero is discarded, and each row keeps
the low 10 bits of its draw.

5.5 Victim buffer
-----------------

A line with W set that must leave the L1 (associativity eviction) moves to the
victim buffer and keeps its thread as owner. The owner's loads and stores find
it there and move it back into the L1 without a fabric request. Any access of
the sibling thread and any snoop that finds it is a conflict under section 5.3
as a write-set hit. When every entry holds a speculative line, the eviction
aborts the owner of the evicted line with cause CAPACITY. If that owner holds
the escalation token and the sibling owns entries, the sibling is aborted
instead. When no entry is free and committed entries are waiting to drain, the
eviction waits for one. Commit turns the thread's entries into committed
entries, which drain to the fabric as WB_FULL writebacks and answer snoops
with their data until they leave. Abort frees them.

The writeback buffer takes at most one new line per cycle, from two
requesters: the MSHRs (evictions and clean copies) and the victim buffer
(drains of committed entries). When both offer a line in the same cycle, an
entry is free and neither line is already in the buffer, they are served in
turn. The requester that was passed over at the last such meeting goes first,
and the MSHRs go first at the first meeting after reset. A requester that
waits for an entry therefore sees at most one allocation of the other
requester before its own.

The writeback buffer judges a line in the cycle it is offered and takes it in
the next cycle, so a requester holds its line until it is taken, and each
requester hands over at most one line every two cycles. The turn passes to
the other requester whenever a line is taken while the other one offers a
line. The REQ of a taken line leaves the writeback buffer in the next cycle at
the earliest. The victim buffer answers an entry read in the cycle after it
is offered, so the MSHRs and the snoop engine hold a read until it is
answered. A snoop read that is not answered in that cycle has found no entry,
and the snoop is looked up again.

5.6 Constrained transactions and capacity
-----------------------------------------

A constrained transaction counts the lines it touches. The count rises by one
when a tracked access of the thread sets R or W on a line where the thread has
neither bit in the L1 nor a victim buffer entry. The access that would raise
the count to 33 aborts the transaction with cause CAPACITY. If that access is
a load it returns LD_ABORTED, and if it is a store it is dropped. Note that a read line that left
for the signature and is read again counts a second time. A transaction
without the constrained flag has no line limit and reaches CAPACITY only
through the victim buffer.

5.7 Escalation and the RETRY window
-----------------------------------

Each thread counts its consecutive aborts of constrained transactions, of any
cause. A commit of any transaction of the thread clears the count, and
aborts of unconstrained transactions leave it unchanged. The count saturates at
4. When it has reached 4, the next outermost constrained TXBEGIN of the thread
sends TOKEN_ACQ and is answered only when the home node grants the token
(RSP_COMP on id 32). Its transaction is escalated. Only one token request of
the L1 is outstanding at a time, so a second escalating TXBEGIN waits until
the token has been released and its release answered.

The RETRY window of an escalated transaction opens in the cycle in which its
first conflict that would abort it is decided, whether from a snoop or from
the sibling. It holds the conflicts decided in that cycle and in the 2,047
cycles after it, 2,048 cycles in all, and it is closed from the next cycle on.
The window opens once per escalated transaction. While it is open, conflicts
with the holder are handled as follows:

* A snoop that would abort the holder is answered SRSP_RETRY and changes
  nothing.
* A sibling load that would abort the holder returns LD_REPLAY.
* A sibling store that would abort the holder is parked, and it is replayed
  when the window closes or the holder's transaction ends.
* A victim buffer overflow aborts the sibling if the sibling owns entries.

A snoop answered SRSP_RETRY changes nothing for either thread, even when it
also conflicts with the sibling. Aborts for causes other than a snoop or
sibling conflict are never held off. After the window closes, conflicts abort
the escalated transaction as usual. A conflict is judged by the window of the
cycle in which it was decided, even when its abort request takes effect later,
so a snoop answered SRSP_RETRY never aborts the holder.

No SRSP_RETRY answers a snoop whose conflict is decided after the window has
closed, and the snoop conflict decision is at most 6 cycles after the snoop is
accepted, unless its lookup is replayed for a tag parity error in the snoop
tag copy or for a tag repair (section 4.4). The window covers about 15 serial
misses at the 128-cycle fabric latency. The token is released with TOKEN_REL
when the escalated transaction commits or aborts.

5.8 Cause priority and status
-----------------------------

When several causes reach one thread in one cycle, the one highest in the
cause table of section 3.2 is recorded. Causes that arrive for a doomed
transaction are not recorded. Each abort produces exactly one pulse of
``abort_valid_o[t]`` with the recorded cause. For an abort raised by a TX
operation (EXPLICIT, NEST_OVERFLOW) the pulse is in or before the cycle of that
operation's response.

Every TX response carries the thread's last-abort fields: cause, code,
conflict_valid, conflict_addr and retry. The first four keep their values
across commits until the next abort. conflict_valid is high for the CONFLICT
causes and for ECC, and low for the others. For ECC the address is that of
the line with the error. The retry hint is computed in
each response from the last cause and the current count of consecutive
constrained aborts, as follows:

1. RETRY_TOKEN when the thread's count of consecutive constrained aborts has
   reached 4, whatever the cause.
2. Otherwise RETRY_NOW for CONFLICT_EXT, CONFLICT_SIB and CONFLICT_SELF.
3. Otherwise RETRY_NONE (CAPACITY, NEST_OVERFLOW, EXPLICIT, ECC, FABRIC,
   TXS_PARITY and NONE).

TXSTAT returns these fields and the current depth, with status ABORTED if the
thread is doomed and OK otherwise. For the example of a TXBEGIN, a tracked
load of 0x8000_1040, a tracked store and an SNP_INV of that line, TXSTAT
returns cause CONFLICT_EXT, conflict_addr 0x8000_1040 with conflict_valid high,
retry RETRY_NOW and status ABORTED at depth 1.

6 Commit and abort
==================

6.1 Commit
----------

The outermost TXEND waits until every store of the thread accepted before it
has been performed and written into its bank. Then, in one cycle, it clears
R and W of the thread on every line, clears the thread's signature and turns
the thread's victim buffer entries into committed entries. The TXEND response
with status OK is valid in the next cycle, and that cycle is the commit point.
From the commit point, the transaction's stores are visible to the sibling and
to snoops. No speculative data is visible outside the cache before the commit
point.

6.2 Abort
---------

An abort takes effect in the cycle in which it is decided. Its flash, in the
next cycle, clears the valid bit of every line with W set for the thread,
clears R and W of the thread, clears its signature, frees its victim buffer
entries, drops its tracked stores that have not been written into a bank and
stops its MSHR targets from setting R or W. The notification is valid in the
cycle of the flash. A clean copy that has started for a store of the
thread is finished and sent, because its data is not speculative
(section 6.3). If the thread held the token, TOKEN_REL is sent.

An abort leaves exactly the pre-transaction memory image, because every line
with W set was clean before its first tracked store (section 6.3) and the
abort only invalidates such lines.

6.3 Clean copy before speculation
---------------------------------

A tracked store to a line that is dirty and lacks W for its thread needs a
copy of the line in a writeback buffer entry. The entry sends WB_KEEP_EXCL
and its data and keeps the line, snoopable, until RSP_COMP. A line filled for
a store arrives clean and needs no copy. At most one writeback per line is in
flight, so a second writeback of a line waits for the first one's RSP_COMP.

The store does not wait for the copy in its queue. It is performed in S2 as a
copy-waiting entry of the store data buffer: W is set for its thread, the
line is marked copy-pending and the copy is requested, and the store pipe
takes the next store in the following cycle. A copy-waiting entry is written
to its bank only after the copy has read the line and taken its writeback
entry. The copy-pending mark then clears and the entries of the line become
ordinary entries. The line stays dirty, because those entries make it newer
than the copy. A copy whose waiting entries have all been dropped leaves the
line clean and exclusive instead.

While a line is copy-pending, every later tracked store of its thread to the
line is also performed as a copy-waiting entry, whatever its lookup showed,
and no second copy is requested. A store in S1 takes W and the mark from a
store of the same line in S2. The store data buffer keeps these rules for a
copy-waiting entry:

* It never combines with an older entry of its word that is not
  copy-waiting, such as an untracked store made before TXBEGIN.
* Like every entry, it reads its word for a partial merge only after every
  older entry of that word has been written.
* The drain before a whole-line read waits only for the entries of the line
  that are not copy-waiting. Copy-waiting entries are not drained and do not
  count toward the drain bound of section 8, so the copy never waits for the
  store that waits for it.

Loads of the owning thread forward from a copy-waiting entry as from any
entry of their thread. A sibling access and a snoop see the W bit as on any
W line (section 5.3), and a snoop that reads the line's data reads the
committed line in the banks, never a copy-waiting entry. A copy-pending line
is never chosen as a victim, because its store data buffer entries hold its
way.

Copy requests wait in order in two registers while the copy engine makes
another copy. A tracked store that needs a copy while both are full parks and
is run again when a copy ends (section 4.5). The oldest request is not offered
to the copy engine while a snoop interlocks its line. The snoop
either aborts the owner, which cancels the request, or is answered
SRSP_RETRY during the owner's RETRY window and changes nothing.

A copy that has not started is cancelled when the thread of its store aborts,
or when its line is marked for a state-word parity error, because every mark
rolls both threads back. The abort drops the copy-waiting entries of the
thread, clears W and the copy-pending mark, and leaves the line valid and
dirty with its committed data, because memory does not have that data. The
marked line is written back as the poisoned WB_FULL of section 9.2.
WB_KEEP_EXCL is sent only for a line that the L1 holds modified when the copy
is read out.

A copy under way is cancelled too if a mark is seen before its line read has
answered. The copy engine sees the mark when the flush names the copy's line,
or as a rollback of either thread while any marked line waits for its flush,
because the flush names one marked line at a time. A cancelled copy sends
nothing and leaves the line dirty, and its store looks the line up again.

Once the read has answered, only the flush naming the copy's line counts as
a mark, because the poisoned WB_FULL gives the line up at the home node. A
rollback while another marked line waits for its flush does not stop such a
copy. If the flush names the line no later than the cycle of the copy's CLEAN
update, the line stays dirty, or becomes clean if the update goes out in that
cycle. The copy engine then offers the line's poisoned WB_FULL to the
writeback buffer, and its store looks the line up again. The copy engine also
watches its line after the CLEAN update while the REQ of its entry is held
for a rollback, as given below, and offers the poisoned WB_FULL if the flush
names the line in that time.

The REQ of a WB_KEEP_EXCL entry is not offered to the fabric in the cycle of
a rollback flash of either thread or in the 3 cycles after it. The rollback
flash of an abort is in the cycle of its notification (section 6.2), and that
of a commit turned into a rollback is in the cycle before its notification.
A rollback checks the state word of every line it clears, and an upset
written in its own cycle is found one cycle later, so the hold lets such a
mark reach the copy engine while the entry still waits. A WB_KEEP_EXCL REQ
that ``stv_fab`` took before the flash is not sent from its holding register
in these 4 cycles either. It therefore leaves at ``fab_req_o`` in the flash
cycle at the latest, or 5 cycles after it at the earliest.

A poisoned WB_FULL offered for a line whose WB_KEEP_EXCL entry is still in
the buffer is taken into that entry, by the copy engine's offer or by the
flush's own. What the line then sends is given in the following table, by the
state of the entry when the offer reaches it.

=====================================  =======================================================================================================
Entry                                  Sent for the line
=====================================  =======================================================================================================
REQ not yet offered                    the poisoned WB_FULL only, and no WB_KEEP_EXCL
REQ offered, beats not all offered     the WB_KEEP_EXCL with every beat not yet offered poisoned, then the poisoned WB_FULL after its RSP_COMP
every beat sent, RSP_COMP outstanding  the WB_KEEP_EXCL with the data read before the mark, then the poisoned WB_FULL after its RSP_COMP
already the poisoned WB_FULL           nothing more, the offer is taken without a second writeback
=====================================  =======================================================================================================

An offer that reaches the entry in the cycle of its RSP_COMP is taken as one
that came before the RSP_COMP.

A mark that reaches the buffer only with the flush's offer, after the copy
engine has let the line go, leaves the beats offered before then unpoisoned.
This is correct, because those beats carry the line's committed data, read
and checked by ECC before the mark while the line had no W bit. The L1 keeps
the line exclusive until the poisoned WB_FULL replaces that data at the home
node, and a snoop of the marked line meanwhile is answered poisoned
(section 8).
If the entry has completed before the flush's offer arrives, the flush's
WB_FULL is a second writeback. A line therefore leaves with at most two
writebacks, and never with two in flight. A copy whose entry has completed
before its line is marked is a writeback of its own, and the poisoned WB_FULL
follows it as section 9.2 gives.

A copy that has started is not cancelled by an abort of its store's thread.
The copy engine interlocks the line and reads it before it asks for a
writeback entry, so a copy that waits for an entry has already read the line.
Its data is the line's committed data, because the copy-waiting entries are
not in the banks while the copy is being made. The copy therefore sends
WB_KEEP_EXCL and its data even when the abort comes first. The abort drops
the copy-waiting entries and keeps the line valid, as above, and unless a
snoop acts on the line meanwhile the copy then leaves it clean and exclusive
in the L1 with that data. The next tracked store to the line needs neither a
copy nor a fabric request. An abort after the mark has cleared invalidates the
line as any W line, and the copy still sends the committed data.

The copy-pending mark is kept with the copy request, not in the line state
word, so a state-word parity error never hides it. Reset clears the mark, the
request and every store data buffer entry. When the store data buffer is full
of copy-waiting entries, a store that needs an entry is run again until a copy
releases its line's entries, and the copies still run because they never wait
for those entries.

6.4 Meeting of commit and abort
-------------------------------

At most one flash operation per thread takes place in a cycle. When an abort
and the commit of the same transaction are ready in one cycle, the abort wins
and TXEND returns ABORTED at depth 0. Both threads can commit or abort in the
same cycle, independently.

7 Fabric protocol
=================

7.1 Channels and credits
------------------------

The fabric port has six channels, listed in the following table.

========  =========  ===============================================  =================================
Channel   Direction  Carries                                          Flow control
========  =========  ===============================================  =================================
REQ       out        requests and completion acknowledgements         credit per message
WDAT      out        writeback data and snoop data, 2 beats per line  credit per beat
SRSP      out        snoop responses                                  credit per message
SNP       in         snoops                                           credit per message, from the L1
RSP       in         dataless answers                                 always accepted
RDAT      in         data answers, 2 beats per line                   always accepted
========  =========  ===============================================  =================================

The L1 holds no REQ, WDAT or SRSP credit after reset. Each pulse of
``fab_req_credit_i``, ``fab_wdat_credit_i`` or ``fab_srsp_credit_i`` grants
one message (one beat on WDAT), and the L1 sends a message only against a
credit it holds. The fabric returns at most one credit per channel per cycle
and never lets the L1 hold more than 16 credits on one channel. The L1 grants
its snoop credits after reset (section 7.7) and returns one with a pulse of
``fab_snp_credit_o`` each time a snoop leaves its queue. The fabric sends a
snoop only against a credit. RSP and RDAT carry only answers to requests whose
buffers were reserved before the request left, so they are accepted in every
cycle.

Every fabric output is driven from a flop, and every fabric input is captured
in a flop before any logic of the L1 uses it. The cycles that these flops add
at each port are given in the following table. Every latency in section 7
is counted at the ports.

========================================================  ======  ===============================================================
Ports                                                     Added   Timing at the port
========================================================  ======  ===============================================================
fab_req_*, fab_wdat_*, fab_srsp_*                         1       a message leaves in the cycle after it is granted
fab_req_credit_i, fab_wdat_credit_i, fab_srsp_credit_i    1       a credit can be used from the cycle after its pulse, so the
                                                                  first message on it leaves two cycles after the pulse
fab_snp_valid_i, fab_snp_i                                1       a snoop enters the snoop queue in the cycle after it arrives
fab_snp_credit_o                                          1       a credit leaves two cycles after its snoop leaves the queue
fab_rsp_*, fab_rdat_*                                     1       an answer is acted on in the cycle after it arrives
fab_reset_o                                               0       see section 7.7
========================================================  ======  ===============================================================

A snoop in its input flop still holds the queue entry of the credit it was
sent against, so the snoop queue needs no entry beyond the four credits.

Inside the L1, the MSHRs, the writeback buffer and the escalation token each
offer their requests to ``stv_fab`` with a valid that is held until the
ready. Each of these sources has a one-entry holding register in ``stv_fab``,
and its ready is high while that register is empty, so a ready never
depends on a request or a credit of the same cycle. An MSHR or token request
that is granted at once leaves from the REQ output flop in the next cycle, so
the register adds no cycle at ``fab_req_o``. A writeback REQ always competes
from the register, one cycle after it is taken, because a rollback can mask
its valid late in the cycle. It therefore leaves at ``fab_req_o`` one cycle
later than before, two cycles after it is offered at the earliest, and the
writeback buffer sends at most one REQ every two cycles. A request that is
not granted waits in the register and competes again in every later cycle,
and the source's ready stays low until it has been granted. A request taken by the ready has
been accepted by the L1, so it is no longer withdrawn. The first WDAT beat of
a writeback whose REQ still waits in the register is not taken, so the beats
keep to the order of section 7.3.

The writeback buffer and the snoop unit offer WDAT beats in the same way, and
in each cycle only one of them, the one holding the WDAT turn, can see its
ready high. The turn is set at the end of the previous cycle. It stays with
the source of a line until the line's second beat has been taken, and between
lines it goes to a source whose beat was left waiting, to each in turn when
both wait. A ready can be high in a cycle without a valid. A beat offered
while the other source holds the turn waits at least one cycle, and a
writeback beat held back for its REQ does not keep the turn from snoop data.

7.2 Transaction ids
-------------------

MSHR m uses id m (0 to 15), writeback buffer entry w uses id 16 + w (16 to 31)
and the escalation token uses id 32. A new request has resend low and carries
the generation of its id, which is 0 after reset. The timeout resend repeats
the request with gen flipped and resend high, and the id keeps the flipped
generation. When a resent request takes an answer, its id changes to the
generation of that answer once the resend has left, so a late answer of the
other generation does not match the next request on the id. A request that
has not been resent takes only answers of its own generation. This holds
until its resend has left the L1, so a request whose timer has expired but
whose resend still waits for a REQ credit takes only answers of the
generation it was first sent with.

7.3 Requests and answers
------------------------

The requests and the answers each one can receive are given in the following
table.

==================  =============================================  ========================================================
Opcode (value)      Sent for                                       Answers
==================  =============================================  ========================================================
RD_SHARED (0)       load miss                                      RDAT (GRANT_S or GRANT_E), or RSP_RETRY
RD_UNIQUE (1)       store miss, alone or with a load miss at once  RDAT with exclusive set, or RSP_RETRY
UPGRADE (2)         store to a shared line                         RSP_GRANT_E, RDAT with exclusive set, or RSP_RETRY
WB_FULL (3)         dirty eviction, committed victim drain         RSP_COMP
WB_KEEP_EXCL (4)    clean copy before speculation                  RSP_COMP
WB_KEEP_SHARED (5)  dirty eviction of a line with R set            RSP_COMP
TOKEN_ACQ (6)       escalating TXBEGIN                             RSP_COMP when the token is granted
TOKEN_REL (7)       end of an escalated transaction                RSP_COMP
COMP_ACK (8)        end of a grant, after the line is installed    none
==================  =============================================  ========================================================

A line arrives on RDAT as two beats that may come in either order and may be
interleaved with beats of other answers. A WB_FULL or WB_KEEP_SHARED leaves the
L1 without ownership (WB_KEEP_SHARED keeps it a sharer). WB_KEEP_EXCL keeps
the L1 the exclusive owner of a clean line.

Each writeback sends its two WDAT beats (snoop low, id of the request, beat 0
first, the two beats in consecutive WDAT transfers) no earlier than the cycle
after its REQ. The timeout resend of a writeback repeats only the REQ. The two
beats belong to the original request, and the writeback buffer entry keeps its
line until both beats have left, even when its RSP_COMP or a failed timeout
ends the request first.

COMP_ACK carries the id and line address of the request it completes and the
generation of the grant it acknowledges, and the home node matches it by
address. It is sent for every grant (RDAT or RSP_GRANT_E), after R or W of the
installing transaction has been set, and it is not sent after RSP_RETRY.

7.4 Snoops
----------

A snoop is answered with one SRSP, and SRSP_ACK_DATA is followed by two WDAT
beats (snoop high, id of the snoop, beat 0 first, in consecutive WDAT
transfers) no earlier than the cycle after the SRSP. SRSPs of different
snoops may leave in any order. The answer is given in the following table, for
the state that the snoop finds after any abort it caused.

=========================================================  ==============  ==================================================
State found                                                SNP_SHARED      SNP_INV
=========================================================  ==============  ==================================================
conflict with an escalated holder inside its window        SRSP_RETRY      SRSP_RETRY
L1 line modified (M)                                       ACK_DATA, to S  ACK_DATA, invalidated
L1 line exclusive clean (E) or shared (S)                  ACK, to S       ACK, invalidated
L1 line clean while a writeback of the line is in flight   ACK_DATA, to S  ACK_DATA, invalidated
committed victim buffer entry                              ACK_DATA        ACK_DATA
writeback buffer entry only, not superseded                ACK_DATA        ACK_DATA
line not held, or only a superseded writeback entry        ACK             ACK
=========================================================  ==============  ==================================================

A writeback buffer entry is superseded when its line is written again in the
L1 after the entry was made, by a plain store or by a transactional store
that commits. The copy-waiting entries of a clean copy (section 6.3) reach
the line after the copy's entry is made, so the commit of their transaction
supersedes that entry. A superseded entry completes its writeback but never
answers a snoop with data, because its data is older than the line's. Any
entry of the line in flight, superseded or not, still counts for the row "L1
line clean while a writeback of the line is in flight", because the home node
may hold that entry's data.

The data sent is that of the newest copy: the L1 line when it is valid and
outside every write set, else a committed victim buffer entry, else a
writeback buffer entry that is not superseded. A committed victim buffer entry that answers with data
is freed. A writeback entry that answers with data continues until its
RSP_COMP. A snoop never inserts a line into a signature, because SNP_INV
aborts every thread with R on the line unless it is answered SRSP_RETRY.

7.5 Home-node rules
-------------------

The home node obeys the following rules, and the L1 relies on them:

1. It processes one transaction per line at a time, and the line stays busy
   until the requester's COMP_ACK, so a snoop never overtakes a fill of the
   same line.
2. A snoop answered SRSP_RETRY cancels the requester's transaction, and the
   home node answers the requester RSP_RETRY. The requester issues again after
   a backoff.
3. A read from the agent recorded as owner is served from memory, because
   that agent dropped a clean or aborted line without notice.
4. An UPGRADE from an agent that is no longer a sharer is answered with data.
5. A writeback that arrives after ownership has moved on is acknowledged with
   RSP_COMP and discarded.
6. One token exists. TOKEN_ACQ requests are granted in arrival order.
   TOKEN_REL is answered RSP_COMP, and a TOKEN_REL from an agent that does not
   hold the token changes nothing and is still answered RSP_COMP.
7. SRSP credits, and the WDAT credits that snoop data needs, never wait for
   the L1's own requests.
8. An agent that answers SNP_SHARED stays recorded as a sharer whatever its
   answer, and the requester gets GRANT_S. Only SNP_INV, WB_FULL or a reset of
   the agent removes it. A snoop of an agent that the home node does not
   record as holding the line records nothing, and the home node discards the
   data of its answer, because that data can come from a writeback buffer
   entry older than another agent's write (section 7.4).
9. A writeback to a busy line is accepted and answered RSP_COMP at once. The
   home node keeps its data until the snoop of that line is answered, and
   newer snoop data replaces it.
10. A resend is never acted on twice. The home node keeps the last answer of
    each transaction id until that id carries a new request and repeats that
    answer to a resend without acting again. A resend whose original has not
    been answered yet is dropped. A resend that arrives after the answer was
    sent, also while the line waits for COMP_ACK, is answered with the kept
    answer.
11. While ``fab_reset_o`` is high, the home node cancels the L1's outstanding
    requests and partial writebacks, discards answers to it, completes its
    own snoops to it as ACK without data, releases the token if the L1 held it
    and records the L1 as holding no lines. It returns the L1's credits only
    after this clean-up and after ``fab_reset_o`` has fallen.
12. Every answer to a resent request, the original's and the repeated one,
    arrives at the L1 with its last RSP or RDAT beat no later than
    FAB_TIMEOUT cycles after the cycle in which the resend left the L1, or
    never. The home node discards an answer that it cannot deliver by then.
    Until the resend has left, the answer to the original is not bounded.
    This bound is an obligation of the home node. An answer delivered later
    carries a generation that the next request on the id may take once that
    request has itself been resent, and the L1 then completes the next
    request with the earlier request's data (test
    ``fabric_beyond_bound_resent_next``).

7.6 Timeouts and the resend
---------------------------

Every outstanding request except TOKEN_ACQ and COMP_ACK has a timer, which
starts in the cycle the request leaves and stops at the first RSP or the first
RDAT beat that answers it. Let the request leave in cycle t. An answer that
arrives in cycle t + FAB_TIMEOUT or earlier stops the timer. Otherwise the
request is sent once more with gen flipped and resend high, no earlier than
cycle t + FAB_TIMEOUT + 3, and the timer of the resend starts in the cycle it
leaves. The first answer of either generation is taken and any later answer
for the same request is dropped.

After a resent request has taken its answer, its id rests and carries no new
request. The rest begins in the cycle after the answer arrives or in the cycle
the resend leaves, whichever is later. It ends when the answer of the other
generation arrives or FAB_TIMEOUT cycles after it began, whichever is first.
A resend that still waits for a REQ credit when its request takes the answer
is sent all the same, and the answer that the home node repeats for it is
dropped. An answer of the other generation that arrives before the resend has
left does not end the rest. This applies to every id, the writeback ids and
the token id included.

A rest that the other answer does not end lasts until at least FAB_TIMEOUT
cycles after the resend left, so every answer that rule 12 of section 7.5
allows has arrived before a new request on the id leaves. An answer that
arrives later than the rule allows is still dropped by a new request that has
not been resent, because that request carries the generation of the answer
taken (section 7.2). The L1 cannot tell such an answer from a genuine one once
the new request has been resent or after a failed request, and relies on the
home node there.

An answer for an id with no request outstanding is dropped, and so is an
answer that arrives no later than the cycle in which the request on its id
leaves. A dataless answer that the table of section 7.3 does not list for the
request outstanding on its id is dropped as well.

When the timer of the resend reaches FAB_TIMEOUT, the error is logged as
FAB_FATAL and the request completes as failed. Its id does not rest, because
rule 12 of section 7.5 leaves no answer to arrive after that cycle. A failed
MSHR returns LD_ERROR to each of its loads, drops its stores, and aborts with
cause FABRIC every transaction that has a tracked target in it. A failed
writeback frees its entry and releases any miss that waited for it. A failed
TOKEN_REL leaves the token released in the L1. The first timeout of a request
is logged and counted as FAB_TIMEOUT.

After RSP_RETRY, the MSHR issues the same request again as a new request
(resend low), and its loads keep waiting. The request leaves 36 cycles after
the RSP_RETRY arrives at the earliest.

7.7 Reset handshake
-------------------

``fab_reset_o`` is high while the L1 is in reset and falls at the first clock
edge after reset ends (section 11). The L1 sends nothing on REQ, WDAT or SRSP
until the fabric has returned credits. ``fab_snp_credit_o`` is high in the
first four cycles in which ``fab_reset_o`` is low, which grants the snoop
credits, one per snoop queue entry. Every fabric input is ignored while
``fab_reset_o`` is high. An input presented in the first cycle in which
``fab_reset_o`` is low is taken, and is acted on one cycle later (section 7.1).

8 Meeting points
================

Requests that meet on one address or resource are resolved as given in the
following table. Where the order is free, both outcomes are correct and the
checker must accept either. The test column names the top-level tests of the
test list and the unit tests (make target and test) that aim at the meeting.
"No test" means that no test aims at it, although the random runs may reach
it.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Meeting
     - Outcome
     - Test
   * - Two loads to one bank in one cycle
     - Loads of the same 8-byte word both proceed. For different words, port 0
       proceeds and port 1 returns LD_REPLAY in its normal response slot.
     - ``bank_conflict``, ``hit_both_ports_same_cycle``
   * - A load and a store of the same thread to one line in one cycle
     - The load is ordered first and does not see the store (section 4.2). A
       load accepted in a later cycle sees it.
     - ``unit-core`` (hit stream phase)
   * - Stores of both threads waiting for the store pipe
     - The pipe takes the threads in turn (section 4.5).
     - ``unit-core`` (store slot sharing phase)
   * - A load and a sibling store to one line in one cycle
     - The load is ordered first. A tracked load puts the line in its read
       set, and the store then aborts the load's thread (CONFLICT_SIB). The
       load does not abort the store's thread and returns the old data or
       LD_ABORTED (section 5.2).
     - ``sibling_same_cycle``
   * - A load and a sibling store to one line in adjacent cycles
     - The access accepted first is ordered first, counted as if its R bit, or
       the W bit of a tracked store that is performed, were already set. The
       conflict table of section 5.3 then applies.
     - ``sibling_same_cycle``, ``pipe_sibling_store_forward``,
       ``pipe_plain_store_abort_load``
   * - Plain stores of both threads to one word
     - They take effect in the order in which they are performed (section
       4.5). When both wait for one miss or install, that order is free.
       Either way, every later load of either thread and the data that
       leaves the L1 show the bytes of the store performed last.
     - ``meet_c_plain_stores_one_word``
   * - A store data buffer write and loads on its bank
     - Loads go first. The buffer's bank read or write is granted without
       regard to the loads of its cycle. When a load reads the bank in that
       cycle, the data unit keeps the access and performs it in the next
       cycle on that bank, taken from the loads, and a load hit on that bank
       in that cycle returns LD_REPLAY. A posted read returns its word two
       cycles after its grant instead of one, and the buffer's next read is
       refused in the cycle of the post. A written entry stays in the buffer,
       and keeps forwarding, until the cycle after its grant. Only other
       requesters refuse the buffer, and a refused read or write is requested
       again with the same bank and row until it is granted. While a
       whole-line read drains the buffer, the entries of its line are chosen
       ahead of the others from the cycle after the drain starts.
     - ``store_drain_busy_banks``, ``unit-core`` (buffer writes
       under loads phase)
   * - A whole-line read and loads on its banks
     - Loads go first. A whole-line read (clean copy, eviction, snoop data,
       move to the victim buffer) that still lacks words 8 cycles after its
       first bank request takes the banks of those words in the next cycle,
       and a load hit on one of them in that cycle returns LD_REPLAY. Every
       word of the line is therefore read within 16 cycles of the first
       request, even with two loads per cycle on its banks. The drain of the
       line's store data buffer entries comes before the first request.
       Because the loads never refuse the buffer, a drain ends within 48
       cycles of its start while the other whole-line read engine is not
       draining. The snoop engine's drain can also wait for the MSHR
       engine's drain and read.
     - ``line_read_bank_steal``, ``store_drain_busy_banks``
   * - An install and loads on its banks
     - Loads go first. An install that still lacks words 8 cycles after its
       first bank write request takes the banks of those words in the next
       cycle, after any whole-line read or store data buffer access that takes
       them in that cycle, and a load hit on one of them in that cycle returns
       LD_REPLAY. Every word of the line is therefore written within 16 cycles
       of the first request, even with two loads per cycle on its banks.
     - ``install_load_starve``
   * - A corrected-word write-back or a scrub read and loads on its bank
     - Loads go first. A write-back of a corrected or poisoned word (section
       9.2), or a scrub read (section 9.4), that has been refused 8 cycles in
       a row takes its bank from the loads in the next cycle, after the
       requesters of the rows above, and a load hit on that bank in that cycle
       returns LD_REPLAY. With two loads per cycle on the bank and no other
       requester of it, each is granted within 9 cycles of its first refusal.
     - ``correction_load_starve`` (write-back), ``meet_a_scrub_read_bound``
       (scrub read), ``scrub_writeback_starve`` (scrub write-back)
   * - A corrected-word write-back racing a store
     - The write-back is cancelled if its word was written, or its way
       reallocated, since the read. The store's data stays.
     - ``meet_correction_store``
   * - A load or store and a clean copy or eviction of its line
     - The line is interlocked from before the store data buffer drain check
       until its flops change. Stores to it park, loads return LD_REPLAY, and
       lookups already in flight finish first. The store is then performed
       against the new state. Tracked stores of the copy's own thread are the
       exception: they pass the copy's interlock and are performed as
       copy-waiting entries while the line is copy-pending (section 6.3). An R or W bit set in the cycle in which the
       line is chosen as the victim goes with the line.
     - ``meet_store_during_copy``, ``pipe_install_victim_load``,
       ``meet_victim_tracked_load``, ``unit-txs-abt`` (test_victim_meet)
   * - A load or store and the install of its own line
     - A load that misses on a line whose fill is outstanding, or waits in the
       install buffer, joins it and is answered after the install (section
       4.3). A store parked on the miss runs again when the line is
       installed, at once if the install fell between its lookup and its park
       (section 4.5). A store that joins a RD_SHARED already sent sends one
       UPGRADE after the install when the line was granted shared.
     - ``mshr_join_before_send``, ``mshr_join_at_hand_over``, ``unit-core``
       (install between lookup and park phase)
   * - Two installs in one set
     - The two installs never work in one set at the same time, so the later
       one waits there until the earlier one has finished. They share the
       victim, line read, line write and state update ports, oldest first.
       An install refused a way gives its entry back to a filled line that
       waits for one (section 4.3).
     - ``meet_a_two_installs_one_set`` (the install order is not visible at the
       ports), ``install_held_ways``, ``unit-mshr`` (held_set)
   * - An eviction and a clean copy of the victim line
     - An install does not evict a line whose clean copy is waiting or under
       way. The way of such a line is left out of the victim choice (section
       4.3), so the install takes another way of the set even while the copy
       waits for a writeback entry. At most three lines are held (the copy
       being made and two waiting requests, whose copy-waiting entries hold
       their ways). A copy asked for after the install's
       victim request was taken, and naming the line chosen, makes the
       install ask again. A waiting copy whose way has been filled with
       another line is not made, and its store looks the line up again.
     - ``copy_wait_evict``, ``copy_blocks_install``
   * - A victim request and a snoop lookup in one cycle
     - The snoop lookup reads the snoop tag copy. The victim request is taken
       without an answer, and the install asks again. A locate or scrub tag
       read that meets a snoop lookup or a victim request waits in stv_tag
       and reads in the next free cycle.
     - ``unit-txs-abt`` (victim phase) for the victim request, no test for
       the locate and scrub reads
   * - A victim request for a set in which a valid line fails parity in the
       snoop tag copy
     - The way of that line is left out of the choice, as a held way is, and
       the read starts the repair of section 9.2. When no way is left, or the
       request is the state-word flush of that line, it is taken without an
       answer and the install asks again. It then finds the entry rewritten
       from a passing copy, or the line invalidated when no copy passes. A
       victim answer never carries a tag error.
     - ``tag_snoop_copy_victim``, ``tag_upset_stolen_lookup``,
       ``tag_victim_pass_dirty``, ``tag_victim_pass_clean``,
       ``tag_victim_pass_read_set``, ``tag_victim_pass_held_ways``,
       ``tag_victim_pass_burst``, ``unit-txs-abt``
       (test_victim_bad_entry)
   * - A line lost to a tag error in every copy and an install of its way
     - The line is invalidated, and its readers and writer aborted, in the
       cycle after the repair check that found it. An install of the way in
       that cycle keeps its new line.
     - ``tag_parity_all_copies``, ``unit-txs-abt`` (tag repair phase)
   * - A scrub action and accesses to the line
     - Before the scrubber rewrites a word, invalidates a line or asks for an
       ECC abort, it reads the line's tag and interlocks the line for 4
       cycles, so that lookups already in flight finish first. Stores to the
       line park, loads return LD_REPLAY and a snoop action waits. The word is
       left alone if another unit holds the line or the word was written
       meanwhile. The lock is released 2 cycles after the action, and a
       corrected word still waiting for its bank is dropped if the word is
       written first.
     - ``scrub_invalidate_load_replay``, ``scrub_invalidate_store_parks``
   * - A scrub action and an install, eviction, copy or snoop of the line
     - The scrubber does not act on a line that an install, eviction, clean
       copy or snoop holds, and it leaves alone a word written after its read,
       whoever wrote it. Once the scrubber holds the line, a snoop action or
       an eviction of it waits for the lock as in the row above.
     - ``meet_a_scrub_line_users`` (the scrubber's hold is not visible at the
       ports, so its timing is predicted from the sweep)
   * - A scrub ECC abort and the owner's commit
     - Order is free. If the abort is taken first, TXEND returns ABORTED with
       ECC (section 6.4). Otherwise TXEND returns OK, the line is dirty
       outside every write set, and the scrubber poisons the word in place.
       DATA_UE is logged once either way.
     - ``retime_scrub_commit_meet``
   * - An upset W bit during a flash
     - Every line the flash clears has its state-word parity checked. A line
       that fails takes a sticky error mark and both threads abort with
       TXS_PARITY. A line taken as valid by the rule of section 9.2, which
       includes every line with W, keeps its valid bit and is written back
       poisoned as WB_FULL and then invalidated. Loads of it meanwhile return
       LD_REPLAY.
       A commit flash in the first cycle in which the flops hold a word
       written failing becomes a rollback, and its TXEND returns ABORTED at
       depth 0 with TXS_PARITY. A rollback flash in that cycle keeps the cause
       it was decided with. An upset that strikes a state flop between writes
       aborts one cycle later (section 9.2), so a commit flash in the upset
       cycle commits, and the line is still written back poisoned.
     - ``inject_flash_parity``, ``inject_state_parity_abort``,
       ``race_state_vote_commit``, ``race_state_vote_rollback``,
       ``unit-txs-abt`` (test_state_parity, test_valid_upset)
   * - A store and the failure of its line's state word
     - A store whose lookup came before the word failed is performed, and its
       state write keeps the line valid with the error mark, also when the
       vote would take it as invalid. The store's data then leaves with the
       poisoned WB_FULL.
     - ``race_state_vote_store``, ``unit-txs-abt`` (test_failing_word)
   * - A state-word flush and a store to the line
     - A store that finds the line marked is run again until the flush has
       invalidated the line, and then misses. Its request waits for the
       RSP_COMP of the poisoned WB_FULL (section 4.3). Tracked stores of the
       aborted transactions are dropped.
     - ``meet_a_flush_store``
   * - A state-word flush and an install
     - The flush goes ahead of installs that have not started and waits for
       those that have.
     - ``copy_wait_flush``
   * - A victim choice and the failure of the victim's state word
     - A victim chosen in or after the cycle in which its word fails is
       answered with the error mark. A line taken as valid then leaves only
       as the poisoned WB_FULL, and a line taken as invalid is replaced as an
       invalid way. An install whose victim was chosen before the word failed
       evicts the line as its answer showed it, because the upset does not
       touch the line's data. A dirty line then leaves as a WB_FULL with its
       data and a clean one is dropped, and the install clears the mark, so
       no poisoned WB_FULL follows.
     - ``race_state_vote_install`` (the cycle of the answer is not visible at
       the ports), ``unit-txs-abt`` (test_failing_word)
   * - A state-word flush and a clean copy of the line
     - A waiting copy is cancelled, and so is a copy under way whose line read
       has not yet answered (section 6.3). The line then leaves only as the
       poisoned WB_FULL. A copy whose line the flush names later offers the
       poisoned WB_FULL when this comes by its CLEAN update or while its REQ
       is held for a rollback. The WB_FULL offered by the copy or the flush takes over the
       copy's entry, and the copy is not sent if its REQ has not been
       offered. Otherwise its beats still to be offered are poisoned and the
       WB_FULL follows after its RSP_COMP, as the table of section 6.3 gives.
     - ``copy_wait_flush`` (waiting copy), ``copy_marked_after_clean``,
       ``copy_marked_comp_race``, ``stress_marked_copies``,
       ``copy_marked_line`` (a listed known failure), ``unit-mshr``
       (marked_copy, copy_marks)
   * - A store and a snoop of one line
     - A store performed before the snoop looks the line up is part of the
       snoop's answer, because the snoop's data read waits for the line's
       store data buffer entries. A store that reaches the line while the
       snoop holds it parks, and runs again after the snoop has acted, against
       the state the snoop left (a miss or an UPGRADE after an invalidate or a
       downgrade). A tracked store between its lookup and its state write
       counts as a W bit of its thread in the snoop's conflict decision.
     - ``mshr_snoop_before_send``, ``copy_wait_snoop``
   * - Two snoops of one line
     - They act in queue order, and the second one acts on the state the first
       one left.
     - ``review_snoop_train_one_set``, ``unit-snp`` (test_same_line)
   * - A fill and a snoop to one set
     - The install waits until the snoop's action is done. The snoop acts on
       the set as it found it at lookup.
     - ``review_two_installs_w_victim_snoop``, ``unit-snp`` (test_mshr_lock)
   * - A snoop and an MSHR or scrubber line lock on its line or in its set
     - The snoop unit holds a set lock for each snoop from its first lookup
       cycle until its response, and ``stv_mshr`` makes no victim request,
       install update or copy clean in a set that was locked in the previous
       cycle. A snoop that waits gives its set lock up from the
       cycle after an MSHR or scrubber lock in its set was seen, and takes it
       back in the cycle after the last one has dropped. From its plan lookup
       until its response it keeps the set lock. The plan lookup is chosen in
       the cycle before it from the locks of that cycle, and its answer is
       discarded when a lock of the line was up in the lookup cycle or in the
       answer cycle. A victim lock of an install whose victim request was
       taken before the set lock reached ``stv_mshr`` is up by that answer
       cycle. The plan of a snoop that arrives in the cycle a lock rises, in
       the cycle after, or in the cycle it drops waits until the cycle after
       the drop.
     - ``snoop_install_set_edges``, ``unit-snp`` (test_mshr_lock_edges),
       ``unit-mshr`` (set lock check on every install and clean)
   * - An eviction and a snoop of the victim line
     - The snoop's action waits until the install has moved the line out, and
       then answers from where the line went (section 7.4). A dirty victim
       answers from the writeback buffer and a clean one as not held. A
       victim with R set is found in the line or in the signatures, so an
       SNP_INV aborts its readers at every timing. A W victim is given in the
       next row.
     - ``meet_c_read_eviction_snoop``, ``unit-snp`` (test_mshr_lock)
   * - A W-line eviction racing an incoming invalidate
     - The snoop finds the line in the L1 or in the victim buffer and aborts
       its owner (CONFLICT_EXT), or gets SRSP_RETRY inside a RETRY window. The
       conflict is never missed.
     - ``meet_w_eviction_invalidate``, ``review_two_installs_w_victim_snoop``,
       ``review_swap_back_snoop``
   * - A snoop to a line with a miss outstanding
     - The snoop is answered from the state the line has, usually not held
       (SRSP_ACK). The miss continues. An UPGRADE whose shared line was
       invalidated meanwhile is answered with data (rule 4 of section 7.5).
     - ``mshr_snoop_before_send``, ``meet_upgrade_invalidated``
   * - A snoop to a line whose writeback is in flight
     - The snoop is answered SRSP_ACK_DATA with the newest copy. The writeback
       continues and receives RSP_COMP (rule 9 of section 7.5).
     - ``meet_snoop_writeback_in_flight``, ``pipe_superseded_copy_snoop``,
       ``model_copy_superseded_snoop``
   * - A snoop and a waiting clean copy of the line
     - The line is copy-pending and has the owner's W, so the snoop conflicts
       (section 5.3). It aborts the owner, which cancels the request and drops
       the copy-waiting entries, and then acts on the line, which stays valid
       and dirty with its committed data. During the owner's RETRY window it
       is answered SRSP_RETRY. The request is not offered to the copy engine
       while the snoop interlocks the line (section 6.3).
     - ``copy_wait_snoop``
   * - A snoop of a line marked for a state-word error
     - If the flush of the line has started, the snoop waits for it and is
       answered from the writeback buffer. Otherwise the snoop is answered
       SRSP_ACK_DATA with every word poisoned and invalidates the line, for
       SNP_SHARED as well, and no flush of the line follows. A snoop whose own
       state write takes the upset has already answered with the data it
       read, and the word is then taken as section 9.2 gives.
     - ``meet_a_snoop_marked``, ``race_state_vote_snoop_inv``,
       ``race_state_vote_snoop_shared``,
       ``inject_state_vote_snoop_inv_modified``,
       ``inject_state_vote_snoop_inv_modified_dirty``,
       ``inject_state_vote_snoop_inv_exclusive``,
       ``inject_state_vote_snoop_shared_modified``
   * - A sibling access and the commit of the transaction that holds its
       line
     - Order is free. If the conflict is decided before the commit takes
       effect, the transaction aborts with CONFLICT_SIB and TXEND returns
       ABORTED, and the sibling load, issued again after its LD_REPLAY,
       returns the pre-transaction data. Otherwise TXEND returns OK and the
       sibling load returns the committed data, at once or after an
       LD_REPLAY. A sibling store is performed after either outcome, so its
       bytes replace those of the transaction. The sibling never sees a mix
       of the two images.
     - ``meet_c_sibling_commit``, ``pipe_upgrade_install_sibling_load``
   * - A snoop in the same cycle as commit
     - Order is free. If the snoop's conflict is decided before the commit
       takes effect, TXEND returns ABORTED and the snoop sees the
       pre-transaction data. Otherwise TXEND returns OK and the snoop sees the
       committed data. The snoop never sees a mix of the two.
     - ``meet_snoop_commit``, ``meet_snoop_commit_whole_line``, ``unit-snp``
       (test_commit_race)
   * - A snoop and an abort in one cycle
     - The snoop acts on the state the abort leaves. Its own conflict with the
       aborted transaction records no second cause.
     - ``meet_both_threads_abort``, ``meet_txabort_conflict``
   * - A TX response and an abort of its thread
     - A response that leaves in or after the cycle of the abort
       notification returns ABORTED with the fields of the new abort. A
       response that leaves before that cycle returns the status and the
       last-abort fields from before the abort, as a tracked load does
       (section 5.2).
     - ``meet_c_tx_response_abort``
   * - Abort and commit of one thread in one cycle
     - The abort wins and TXEND returns ABORTED.
     - ``unit-txs-abt`` (test_commit_race)
   * - Aborts of both threads in one cycle
     - Both take effect in that cycle with their own causes, and both
       notifications may be valid in the same cycle.
     - ``meet_both_threads_abort``, ``unit-txs-abt`` (test_commit_race)
   * - A TXABORT and a conflict for one thread in one cycle
     - The conflict cause is recorded (it ranks above EXPLICIT), and TXABORT
       returns ABORTED.
     - ``meet_txabort_conflict``, ``unit-txs-abt`` (test_priority)
   * - Two conflicts of one cause for one thread in one cycle
     - The thread aborts once with that cause and one notification. The
       conflict address is that of one of the two accesses, and which one is
       free.
     - ``meet_b_two_sibling_conflicts`` (the decision cycle of each conflict is
       not visible at the ports)
   * - A conflict and the end of the transaction it names
     - The abort is dropped when the transaction has committed or aborted
       before the abort would take effect, and the thread's next transaction
       is unaffected (section 5.3).
     - ``pipe_upgrade_install_sibling_load``, ``unit-txs-abt`` (test_stale)
   * - An abort and the stores of its thread
     - A tracked store in the store pipe in the cycle of the flash, and a
       performed tracked store not yet written into its bank, are dropped.
       Untracked stores are performed as usual.
     - ``abort_restores_image``, ``meet_store_during_copy``
   * - An abort and a tracked fill of the thread in one cycle
     - The abort wins. The fill is installed without R or W, and the loads of
       the aborted transaction waiting on it return LD_ABORTED.
     - ``unit-mshr`` (tracked)
   * - A flash and a W line entering the victim buffer in one cycle
     - A line whose owner commits at that edge enters as a committed entry,
       and one whose owner aborts is dropped.
     - ``pipe_commit_victim_install``, ``unit-snp`` (test_vb_search, commit
       only)
   * - An abort and a clean copy for a store of its thread
     - The copy-waiting entries of the thread are dropped, W and the
       copy-pending mark are cleared, and the line stays valid and dirty. A
       copy that has not started is cancelled. A copy that has started,
       including one that has read its line and waits for a writeback entry,
       sends WB_KEEP_EXCL with the committed data and leaves the line
       clean and exclusive (section 6.3).
     - ``copy_wait_flush`` (copy not started), ``copy_pending_abort``,
       ``copy_wait_abort``, ``copy_abort_started``
   * - A store to a copy-pending line
     - A tracked store of the owner is performed as a copy-waiting entry and
       requests no copy, also one cycle behind the store that made the line
       copy-pending. It does not combine with an older entry of its word that
       is not copy-waiting. A store of the sibling or an untracked store of
       the owner conflicts with W as on any W line (section 5.3).
     - ``copy_pending_commit``, ``copy_pending_merge_older``, ``unit-core``
       (transactions phase)
   * - A sibling load of a copy-pending line
     - The load sees the owner's W and aborts it (CONFLICT_SIB), as on any W
       line, and then returns the committed word.
     - ``copy_pending_sibling_load``
   * - A scrub action and a copy-pending line
     - The scrubber meets the committed line in the banks, because the
       copy-waiting entries are not written yet. A corrected word is written
       back as for any line. An uncorrectable word aborts the owner with ECC
       as for any W line, and the abort then keeps the line valid and dirty as
       in the abort row above. That word is never returned as good data
       afterwards. A later load of it returns LD_POISON, and the line leaves
       with the word poisoned.
     - ``meet_c_scrub_copy_pending``
   * - A state-word error mark and a copy-pending line
     - The mark rolls both threads back, which drops the copy-waiting entries
       and the waiting request. The mark is not held in the state word, so an
       upset never hides it. The line then leaves only as the poisoned WB_FULL
       (section 9.2).
     - ``copy_wait_flush`` (state parity rounds), ``stress_marked_copies``,
       ``copy_marked_line`` (a listed known failure)
   * - Reset and a copy-pending line
     - Reset clears the copy requests, the copy-waiting entries and the
       mark with every line of the cache. No copy of the line leaves after
       reset.
     - ``copy_pending_reset``
   * - A full store data buffer of copy-waiting entries
     - A store that needs an entry is run again until a copy has released
       its line's entries. The copies still run, because their drain never
       waits for copy-waiting entries, and TX operations of other threads wait
       behind their stores as usual.
     - ``copy_pending_full_buffer``
   * - An escalation hold or an interlock that ends in the S1 or S2 cycle of a store it stops
     - A store that parks on the hold or the interlock in that cycle is run
       again in the second cycle after it, judged from the thread state and
       the locks that follow the end (section 4.5). A store whose S2 cycle
       already sees the end is not parked.
     - ``unit-core`` (escalation hold phase, ended by the holder's commit),
       ``escalation_sibling_held``
   * - Two misses to one line in one cycle
     - They share one MSHR and send one request, RD_UNIQUE if either is a
       store.
     - ``meet_two_misses_one_line``, ``formal-mshr``
   * - A miss to a line with a writeback in flight
     - The MSHR is allocated, and its REQ is sent only after the writeback's
       RSP_COMP. Misses offered in every cycle, such as loads refused by the
       full MSHR, do not hold the REQ back after the RSP_COMP.
     - ``mshr_miss_during_victim_drain``, ``stress_marked_copies``,
       ``unit-mshr`` (wb_wait, wb_poll_busy)
   * - A miss to a line in the victim buffer
     - The owner thread's access moves the line back without a fabric request.
       A sibling access is a conflict (section 5.5). For a committed entry the
       order is free, so the entry moves back or the access waits for its
       writeback and misses.
     - ``pipe_victim_store_hit``, ``pipe_committed_victim_drain_load``,
       ``mshr_miss_during_victim_drain``, ``vb_committed_miss``,
       ``vb_swap_back_drain_sweep``
   * - MSHRs and victim buffer drains offering lines to the writeback buffer
     - They are served in turn (section 5.5).
     - ``unit-mshr`` (wb_fair)
   * - A shared line with an UPGRADE outstanding is evicted or invalidated for
       an uncorrectable data error
     - The home node still counts the L1 as a sharer and answers RSP_GRANT_E
       without data. The UPGRADE completes without changing any line, its
       COMP_ACK is sent, and the parked store misses again with RD_UNIQUE. A
       load that joined the UPGRADE misses again when it is issued again and
       is answered after the install of the store's new request (section
       4.3).
     - ``upgrade_lost_evicted``, ``upgrade_lost_invalidated``,
       ``upgrade_lost_after_abort``, ``mshr_upgrade_invalidate_sweep``,
       ``store_wake_lineless``
   * - RETRY from the home node
     - The MSHR issues its request again as a new request after the backoff
       of section 7.6. No transaction aborts and the loads keep waiting.
     - ``meet_home_retry``, ``unit-mshr`` (retry)
   * - Full queues and buffers
     - A full store queue holds ``st_req_ready_o[t]`` low. A load that finds
       every MSHR busy or a full target list returns LD_REPLAY, and a store
       in that case stays parked until an MSHR is free. A full writeback
       buffer delays the eviction, clean copy or install that needs an entry.
       While one install waits for an entry and the other waits to read out
       its own victim, the fills behind them wait until a writeback is
       answered (section 4.3).
       The snoop queue cannot overflow, because the fabric sends snoops only
       against credits.
     - ``meet_full_store_queue``, ``store_parked_many_misses``, ``unit-mshr``
       (full)
   * - A double-bit error on a dirty line read transactionally
     - The word is poisoned in place, the load returns LD_POISON, the
       transaction aborts with ECC, the error is logged as DATA_UE, and any
       later writeback of the line carries the poison.
     - ``ecc_dirty_tracked_read``
   * - A nesting overflow while suspended
     - The TXBEGIN returns ABORTED at depth 15 with NEST_OVERFLOW. The thread
       stays suspended and doomed, and its untracked accesses proceed.
     - ``nest_overflow_suspended``, ``nest_overflow_suspended_untracked``
   * - A snoop or sibling load that conflicts with the token holder inside its
       window
     - The snoop is answered SRSP_RETRY and the load returns LD_REPLAY
       (section 5.7). A snoop that also conflicts with the sibling changes
       nothing for either thread.
     - ``escalation_retry_window``, ``unit-snp`` (test_escalated)
   * - Conflicts with the token holder decided at the edge of its window
     - A conflict decided in the last cycle of the window is held off (section
       5.7), and one decided in the next cycle aborts the holder. This holds
       for snoops, sibling loads and sibling stores, and for a window opened
       by any of them.
     - ``escalation_retry_window``, ``unit-txs-abt`` (test_window_edge)
   * - A sibling store to the other thread's R line during escalation
     - Inside the window the store is parked until the window closes or the
       holder's transaction ends, and the window opens with it if it was not
       open. After the window, the store aborts the holder.
     - ``escalation_sibling_held``, ``escalation_sibling_after_window``
   * - A snoop and the end of the escalated transaction
     - A snoop whose conflict is decided in the cycle of the holder's commit
       or abort finds no conflict with it. A snoop decided RETRY before that
       cycle is still answered SRSP_RETRY.
     - ``meet_b_snoop_escalated_end``
   * - Escalating TXBEGINs of both threads
     - Only one token request of the L1 is outstanding (section 5.7). When
       both threads wait, the thread that was not granted last goes first
       (thread 0 after reset), and the other waits until the TOKEN_REL of
       the first has been answered.
     - ``meet_b_both_escalate``, ``model_token_release_resend``, ``unit-txs-abt``
       (test_escalation). The order after reset cannot be reached at the
       ports, because both threads wait only behind the release of a token
       that was granted after the reset.
   * - An escalating TXBEGIN and snoops or answers while it waits
     - The thread stays idle until the grant, so snoops and sibling accesses
       meet nothing of it and no RETRY window runs. An answer on the token id
       other than RSP_COMP is dropped (section 7.6).
     - ``meet_b_escalate_wait_snoops``
   * - Requests of several sources on REQ
     - The timeout resends, the MSHRs (requests and COMP_ACK), the writeback
       buffer and the token are served round robin, from the source after the
       one served last. Order is free.
     - ``meet_b_req_round_robin``, ``meet_b_req_sources``
   * - Writeback data and snoop data on WDAT
     - The two beats of a line leave in consecutive transfers. When both
       sources wait between lines, they take turns. Order is free. A
       writeback's first beat waits while its REQ waits for a credit, and
       snoop data passes it meanwhile (section 7.1).
     - ``meet_b_wdat_turns``, ``meet_b_wdat_sources``,
       ``fabric_wb_data_behind_held_request``
   * - A timeout racing a late answer
     - An answer that arrives in the cycle the timer expires is taken and
       nothing is resent. After a resend, the first answer of either
       generation is taken and the other is dropped. An answer in the cycle of
       the second timeout is taken and nothing is logged as fatal.
     - ``fabric_read_answer_timeout_edges``, ``fabric_resend_comp_boundary``
   * - A write of FAB_TIMEOUT while requests are outstanding
     - A running timer is judged by the new value from the second cycle
       after the write, counted from the cycle in which its request left
       (section 7.6). A request that is already past the new value times
       out in that second cycle. A value of 0 stops every running timer, so
       an answer that arrives later completes its request with no resend.
     - ``meet_c_timeout_write``
   * - Error events of several units in one cycle
     - The log captures one and counts the others as overflow, and each
       counter steps by the number of its events (section 9.5).
     - ``unit-snp`` (tb_ras test_error_log and test_counters)
   * - A register read and a counter event
     - A read in the cycle after the event returns the count from before it
       (section 9.5).
     - ``unit-snp`` (tb_ras test_counter_timing)
   * - CNT_CLEAR and a counter event
     - Events in the cycle of the clear and in the cycle before it are lost
       (section 9.5).
     - ``meet_b_cnt_clear``
   * - A write of 1 to ERR_STATUS.VALID or an IRQ_STATUS bit and an event in
       one cycle
     - The event wins (section 10.1). The log is cleared and captures the new
       event, and ERR_OVERFLOW restarts from the other events of that cycle.
     - ``meet_b_status_clear``

9 RAS
=====

9.1 Protection
--------------

Every 64-bit data word in the banks, the victim buffer and the writeback
buffer is stored as a (72,64) Hsiao SECDED codeword, data in bits [63:0] and
check bits in [71:64]. The check-bit columns are those of ``stv_secded_pkg``.
A poisoned word is stored with its check bits inverted, so its syndrome is
0xFF, which the decoder reports as poison and not as a new error. A double-bit
error whose syndrome happens to be 0xFF is therefore also reported as poison.
Each tag entry, each line state word and each 64-bit signature word carries
one parity bit.

9.2 Error policy
----------------

The action for each error is given in the following table.

==============================================  ==========================================================================================
Error                                           Action
==============================================  ==========================================================================================
Single-bit data error                           corrected on the path that found it (load in T+4, store merge, copy, eviction, snoop, scrub), the word written back, counted and logged as DATA_CE
Uncorrectable, line in a write set              owner aborts with ECC and the abort invalidates the line, logged as DATA_UE
Uncorrectable, clean line                       line invalidated (R moves to the signatures), the load returns LD_REPLAY and refetches, logged as DATA_UE
Uncorrectable, dirty line outside write sets    word poisoned in place, the load returns LD_POISON, outgoing data carries poison, logged as DATA_UE
Uncorrectable, dirty line, tracked reader       as above, and the reading transaction aborts with ECC
Poisoned word, any line state                   the load returns LD_POISON and a tracked reader aborts with ECC, never refetched, logged or scrubbed
Uncorrectable in the victim buffer              owner of a speculative entry aborts with ECC, a committed entry is written back poisoned, logged as VB_UE
Uncorrectable in the writeback buffer           written back poisoned, logged as WB_UE
Tag parity in one copy                          the access and every lookup in the read cycle of the repair are replayed (section 4.4), the entry rewritten from a copy that passes, logged as TAG_PARITY
Tag parity in every copy                        line invalidated, logged as TAG_PARITY if clean and as TAG_FATAL if dirty, threads with R or W on it abort with ECC
State word parity                               both threads abort with TXS_PARITY, a line taken as valid written back poisoned as WB_FULL and invalidated, logged as STATE_PARITY
Signature word parity                           both threads abort with TXS_PARITY, logged as SIG_PARITY
Fabric timeout                                  resent once and logged as FAB_TIMEOUT, then logged as FAB_FATAL (section 7.6)
==============================================  ==========================================================================================

An abort for TXS_PARITY applies to each thread that is in a transaction. A
load that finds an uncorrectable error in a write-set line returns LD_REPLAY.
The load requests the owner's abort in the cycle of its response, so the
abort notification is valid one cycle after the response, and the same holds
for the ECC abort of a tracked reader of poison. A single-bit
error found again before its corrected word is written back is counted
again. A flash checks the state-word parity of every line it clears
(section 8).

A load's uncorrectable word is judged by the line state at its correction
stage, not at its lookup. A clean line that an untracked store has made dirty
since the lookup takes the dirty-line policy, so the load returns LD_POISON
and the word is poisoned in place. A line that a tracked store has put in a
write set since the lookup takes the write-set policy, with the thread of
that store as the owner.

A state word that fails parity is taken as a valid line when at least two of
its valid, dirty and exclusive bits are set, and as an invalid line otherwise.
A dirty line is always exclusive and an invalidation clears all three bits,
so one upset of any bit of a word, its valid bit included, leaves a modified
line valid and an invalid line invalid. Only a clean line (shared or
exclusive) can be taken as invalid after it was valid, and memory holds its
data.

Every read of the word (lookup, victim choice, scrub, flush) and the
next-state logic take the word by this rule and show it with its error mark.
The next edge stores the word with the mark, and with its dirty and exclusive
bits cleared when it is taken as invalid. The lookups, the victim choice and
the scrub read see a word written failing, as every injection is, from the
first cycle in which the flops hold it, and both threads abort with
TXS_PARITY in that cycle. These reads are registered one cycle ahead, so an
upset that strikes a state flop between writes is seen by them, and aborts
both threads, one cycle later. Section 8 counts a word as failing from the
cycle in which these reads see it.

A line taken as valid is written back poisoned as the table gives. A line
taken as invalid is logged and aborts the transactions as the table gives,
but nothing is written back, and a later access to the line misses. An
UPGRADE gives no exclusive bit to a line taken as invalid. A store, an
install and a snoop that meet the failing word are given in section 8.

A whole-line read (clean copy, eviction, snoop data) logs each word it finds
in error once and writes the word back into its bank, corrected or poisoned.
An uncorrectable word is poisoned in place whatever the state of the line,
because the read has already passed it on poisoned. The line keeps the state
its user gives it, and a later read of the word finds poison and logs
nothing. Note that a clean line read for a snoop is therefore not refetched
for that word.

A corrected or poisoned word is not written back if the word was written, or
its way reallocated, since the read. The write-back of a load or of the
scrubber is cancelled when any other write (a store data buffer write, an
install write or another write-back) reaches its bank row between its read and
its own write, including the cycle in which the corrected word is held before
it is encoded. A cancelled write-back changes nothing that a requester sees.
The load response still carries the corrected word, the bank keeps the newer
write, and a single-bit error that was not written back is corrected, counted
and logged again on its next read.

9.3 Poison
----------

A word received on RDAT with its poison bit set is stored poisoned and counted
as DATA_POISON. A full 8-byte store replaces a poisoned word with good data. A
partial store into a poisoned word leaves it poisoned. A partial store into an
uncorrectable word is handled by the policy of section 9.2 for the line as the
store leaves it. The store has already made the line dirty when it is merged,
so outside the write sets the word is poisoned in place and logged as DATA_UE,
also in a line that was clean. A poisoned word, or a word of a dirty line
found uncorrectable, leaves on WDAT with its poison bit set. A word found
uncorrectable by a load of a dirty line or by a whole-line read stays poisoned
in its bank (section 9.2). The WB_FULL that a state-word parity error sends
for a line taken as valid has every word poisoned.

9.4 Scrubber
------------

When CTRL.SCRUB_EN is set, the scrubber starts one line every SCRUB_INTERVAL
cycles (a value below 2 acts as 2), visiting line indices set x Ways + way in
increasing order and wrapping. An invalid line is skipped without bank
accesses. The words of a valid line are read in bank cycles that no access
needs, or in the cycle after a read has been refused 8 times in a row, when it
takes its bank from the loads (section 8). They are handled by the policy of
section 9.2, except that poisoned words are skipped. A word in error is acted on under the line interlock of section 8.

9.5 Error log and counters
--------------------------

Every error event has a class, listed in the following table with the unit
codes of the log.

=====  ================  ==================================================
Class  Name              Event
=====  ================  ==================================================
1      DATA_CE           single-bit data error corrected
2      DATA_UE           uncorrectable data error in the banks
3      DATA_POISON       poisoned word received from the fabric
4      TAG_PARITY        tag parity error
5      TAG_FATAL         tag parity error in every copy of a dirty line
6      STATE_PARITY      line state word parity error
7      SIG_PARITY        signature word parity error
8      FAB_TIMEOUT       first timeout of a fabric request
9      FAB_FATAL         second timeout of a fabric request
10     VB_UE             uncorrectable data error in the victim buffer
11     WB_UE             uncorrectable data error in the writeback buffer
=====  ================  ==================================================

The unit codes are REQ (0), TAG (1), DATA (2), TXS (3), SIG (4), MSHR (5), WB
(6) and FAB (7).

The first-error log (ERR_STATUS, ERR_ADDR_LO, ERR_ADDR_HI) captures the first
event of any class except DATA_POISON while ERR_STATUS.VALID is low. Each
later event while VALID is high increments ERR_OVERFLOW. When several events
arrive in one cycle with the log empty, one with the lowest unit code is
captured (which one is free) and the others count as overflow. The address is
the word address for data errors and the line address otherwise. ADDR_VALID is
low, and the address reads zero, when the address is unknown (a signature
error, a token request, a state-word error as given below). Writing 1 to
VALID clears the whole log and ERR_OVERFLOW.

A state-word parity error is logged once the tag of its line has been read
through the snoop tag copy, which waits while snoop lookups use that copy.
State words that fail in one cycle are one event, logged with the set, the
way and the line address of the lowest set and way among them. The event has
no address when that way is installed or its tag is lost before the tag
answer, or when its tag fails parity. An error found while an earlier one
still waits for its tag read is logged after it without a set, a way or an
address.

Every counter is 32 bits wide and saturates at 0xFFFF_FFFF. Each error event
increments the counter of its class, so several events of one class in one
cycle increment it by their number. Each abort increments the counter of its
thread and recorded cause, each commit point increments the commit counter of
its thread, and each abort whose conflict was found only in the thread's
signature increments its signature-hit counter. CNT_RETRY_SENT counts each
SRSP_RETRY in the cycle in which it is at ``fab_srsp_o``, and CNT_TOKEN_ACQ
counts token grants. Writing 1 to CTRL.CNT_CLEAR clears every counter. An
event in the cycle of the clear or in the cycle before it is lost, and an
event in the cycle after it is counted. The event of an abort is in the cycle
of its notification (section 6.2), one cycle after the abort takes effect.
A counter includes an event from the second cycle after it, so a read in the
cycle after the event returns the count from before it.

9.6 Injection
-------------

An armed injection inverts chosen bits on the next write to a chosen array.
Software writes INJ_POS and then INJ_CTRL with ARM set. INJ_POS can also be
written while an injection is armed, which then inverts the new positions. On the next write to
the target array, the bit at POS0 is inverted if FLIP[0] is set and the bit at
POS1 if FLIP[1] is set (once if both name one bit). ARM clears in the next
cycle for the DATA target and one cycle later for the STATE, TAG, SIG and
VB targets, whose flips are reported from a flop. A write of INJ_CTRL with
ARM clear disarms. When a write covers several words, the bits go into the
lowest-numbered word written in its cycle, which for the DATA target is the
word of the lowest-numbered bank written. An install writes every word whose
bank is free, so its flips go into word 0 of the line unless another access
holds that bank in the install's first write cycle. A position beyond the
width of the target word inverts nothing. The targets and their bit positions
are given in the following table.

======  =====  =================================================  ===================================================================================
Target  Value  Next write                                         Bit positions
======  =====  =================================================  ===================================================================================
DATA    1      any bank write (store, install, correction, swap)  codeword bits 0 to 71, check bits at 64 to 71
TAG     2      any tag write, in the copies selected by COPIES    tag from 0 (address bits [43:6+log2(Sets)]), parity just above it (31, or 34 at layout)
STATE   3      a single-line state word write (not a flash)       W0 0, W1 1, R0 2, R1 3, error mark 4, exclusive 5, dirty 6, valid 7, parity 8
SIG     4      a signature insertion (the word of hash 0)         data 0 to 63, parity 64
VB      5      a victim buffer insertion (word 0 of the line)     codeword bits 0 to 71, check bits at 64 to 71
======  =====  =================================================  ===================================================================================

Target values 0, 6 and 7 flip nothing, and ARM clears at once. COPIES bit c
selects tag copy c: load port 0 (0), load port 1 (1), store (2) and snoop (3).

10 Register map
===============

10.1 Access rules
-----------------

The registers sit in a 4 KiB window addressed by ``paddr[11:0]`` and are 32
bits wide. Every access completes in its access phase with no wait state, so
PREADY is high in every cycle out of reset. A write takes effect at the end of
its access phase, and a read returns the value held before that edge. PREADY is low while the block is in
reset. An access to an offset where no register is mapped, or with
``paddr[1:0]`` not zero, completes with PSLVERR high, reads as zero and changes
nothing. A write to a read-only register or field is ignored and does not
raise PSLVERR. Reserved bits read as zero.

The access types are given in the following table.

======  ===========================================================
Access  Meaning
======  ===========================================================
RO      read only
RW      read and write
W1C     read, and writing 1 clears the bit
WO      write only, reads as zero
RW1S    software writes 1 to set it, hardware clears it when done
======  ===========================================================

When a hardware event and a W1C write meet on one bit in one cycle, the event
wins and the bit stays set.

10.2 Map
--------

The registers are listed in the following table. Counter offsets are formed
from a class value (section 9.5) or a cause value (section 3.2).

=================  ==================  ======  ===========  ==========================================================================
Offset             Name                Access  Reset        Fields
=================  ==================  ======  ===========  ==========================================================================
0x000              ID                  RO      0x5354_0100  [31:16] PART = 0x5354, [15:8] MAJOR = 1, [7:0] MINOR = 0
0x004              CONFIG              RO      0x1020_1037  [3:0] SET_BITS, [7:4] WAY_BITS, [15:8] MSHRS, [23:16] VICTIM_ENTRIES, [31:24] WB_ENTRIES
0x008              CTRL                RW      0x0000_0001  [0] SCRUB_EN, [1] CNT_CLEAR (WO)
0x00C              SCRUB_INTERVAL      RW      0x0000_0400  [15:0] INTERVAL, cycles between scrubbed lines
0x010              FAB_TIMEOUT         RW      0x0000_1000  [15:0] TIMEOUT, cycles, 0 disables the timers
0x020              ERR_STATUS          mixed   0x0000_0000  [0] VALID (W1C), [1] FATAL, [2] ADDR_VALID, [7:4] CLASS, [10:8] UNIT, [14:12] WAY, [23:16] SYNDROME, [30:24] SET
0x024              ERR_ADDR_LO         RO      0x0000_0000  [31:0] ADDR[31:0]
0x028              ERR_ADDR_HI         RO      0x0000_0000  [11:0] ADDR[43:32]
0x02C              ERR_OVERFLOW        RO      0x0000_0000  [31:0] COUNT, events while VALID was set
0x030              IRQ_STATUS          W1C     0x0000_0000  layout of section 10.3
0x034              IRQ_ENABLE          RW      0x0000_0000  layout of section 10.3
0x040              INJ_CTRL            mixed   0x0000_F000  [0] ARM (RW1S), [6:4] TARGET, [9:8] FLIP, [15:12] COPIES
0x044              INJ_POS             RW      0x0000_0000  [6:0] POS0, [22:16] POS1
0x100 + 4 x class  CNT_ERR_<class>     RO      0x0000_0000  [31:0] COUNT, class 1 to 11 (0x104 to 0x12C)
0x200 + 4 x cause  CNT_ABORT0_<cause>  RO      0x0000_0000  [31:0] COUNT, thread 0, cause 1 to 9 (0x204 to 0x224)
0x240 + 4 x cause  CNT_ABORT1_<cause>  RO      0x0000_0000  [31:0] COUNT, thread 1, cause 1 to 9 (0x244 to 0x264)
0x280              CNT_COMMIT0         RO      0x0000_0000  [31:0] COUNT, commit points of thread 0
0x284              CNT_COMMIT1         RO      0x0000_0000  [31:0] COUNT, commit points of thread 1
0x288              CNT_SIG_HIT0        RO      0x0000_0000  [31:0] COUNT, signature-only aborts of thread 0
0x28C              CNT_SIG_HIT1        RO      0x0000_0000  [31:0] COUNT, signature-only aborts of thread 1
0x290              CNT_RETRY_SENT      RO      0x0000_0000  [31:0] COUNT, SRSP_RETRY answers sent
0x294              CNT_TOKEN_ACQ       RO      0x0000_0000  [31:0] COUNT, escalation tokens granted
=================  ==================  ======  ===========  ==========================================================================

Offsets 0x100, 0x200 and 0x240 are not mapped, because class and cause value
0 mean none. CONFIG reads the values of the instantiated configuration, so its
reset value above is that of the default configuration. ERR_STATUS.FATAL is
high when CLASS is TAG_FATAL or FAB_FATAL, and SYNDROME holds the SECDED
syndrome of a data error and zero otherwise. SET and WAY name the state word
of a STATE_PARITY event (section 9.5) and are zero otherwise. A new
FAB_TIMEOUT value is used by the timers from the second cycle after its write.

10.3 Interrupts
---------------

The IRQ_STATUS and IRQ_ENABLE bits are given in the following table. A status
bit is set by its event and cleared by software. ``irq_o`` is registered and is
high in the cycle after any bit is set in both IRQ_STATUS and IRQ_ENABLE.

=====  ============  ======================================================================
Bit    Name          Set by
=====  ============  ======================================================================
0      CE            DATA_CE
1      UE            DATA_UE, VB_UE or WB_UE
2      PARITY        TAG_PARITY, STATE_PARITY or SIG_PARITY
3      FATAL         TAG_FATAL or FAB_FATAL
4      TIMEOUT       FAB_TIMEOUT
5      POISON_IN     DATA_POISON
6      LOG_OVERFLOW  an error event while ERR_STATUS.VALID is set
7      INJ_DONE      an armed injection has taken its write, also when it inverts no bit
=====  ============  ======================================================================

The PARITY bit of a state-word error is set when the error is logged
(section 9.5), not when it is found.

11 Reset
========

``rst_ni`` resets the block asynchronously, and the block leaves reset through
a two-stage synchronizer. Let E1 and E2 be the first two rising edges of
``clk_i`` at which ``rst_ni`` is high. Reset ends at E2, and the first cycle
after reset is the one that follows E2, so a transfer presented in it is
accepted at the next edge (E3). The block has one clock and one reset, so a
reset of the block alone is a reset of everything behind its ports, and the
fabric sees it through ``fab_reset_o``.

The outputs during reset are given in the following table. Inputs other than
``rst_ni`` are ignored during reset. The fabric inputs are also ignored in the
first cycle after reset, because ``fab_reset_o`` is still high in it.

=======================================  ===============================================
Output                                   In reset
=======================================  ===============================================
ld_req_ready_o, st_req_ready_o           low
ld_rsp_valid_o, tx_rsp_valid_o           low
abort_valid_o                            low
fab_req_valid_o, fab_wdat_valid_o        low
fab_srsp_valid_o, fab_snp_credit_o       low
fab_reset_o                              high, falls at E3
apb_rsp_o (PREADY, PRDATA, PSLVERR)      low
irq_o                                    low
=======================================  ===============================================

Reset clears every line's valid bit, both threads to idle, the last-abort
fields to CAUSE_NONE, the escalation counts, the signatures, the victim
buffer, the MSHRs, the writeback buffer, the credits, the counters and the
registers to their reset values. The tag and data SRAMs are not cleared and
need not be, because no line is valid. Requests in flight at the reset are
lost, and the home node clears its side (rule 11 of section 7.5).

In the first cycle after reset ends, ``ld_req_ready_o`` and ``st_req_ready_o``
are high and PREADY is high, so a load, a store, a TX operation and a register
access can each be accepted in that cycle. A miss accepted then waits for
fabric credits before its request leaves.

12 Measured targets
===================

The harness measures the targets in the following table.

================================  ===================================================================================  ====================================
Target                            Workload                                                                             Pass
================================  ===================================================================================  ====================================
Hit throughput                    20,000 cycles of random hits inside transactions, both load ports and 1 store/cycle  at least 1.9 loads per cycle
Abort latency                     snoop conflicting with a write set of 1 line and of 400 lines                        abort_valid_o within 12 cycles of snoop accept
Error injection                   one error per 1,000 accesses over 200,000 accesses                                   no silent corruption, every single-bit error corrected
Progress                          8 agents hammering one line with constrained transactions                            every escalated transaction commits within 5 attempts
================================  ===================================================================================  ====================================

A snoop is accepted in the cycle in which ``fab_snp_valid_i`` is high. The
throughput run states its stores per copied line and reports clean copies per
store. The injection run prints every injected error that was not corrected or
reported.
