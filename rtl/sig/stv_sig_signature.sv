// =============================================================================
// stv_sig_signature.sv : Per-thread H3 read signatures with parity
// =============================================================================

module stv_sig_signature
  import stv_pkg::*;
#(
    parameter  stv_cfg_t    Cfg         = StvDefaultCfg,
    parameter  int unsigned InsertPorts = 1,
    parameter  int unsigned LatePorts   = 0,
    localparam int unsigned TestPorts   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Tests (store and snoop lookups), answered one cycle later
    input  logic       [TestPorts-1:0]              test_valid_i,
    input  line_addr_t [TestPorts-1:0]              test_addr_i,
    output logic       [TestPorts-1:0][Threads-1:0] test_hit_o,

    // Read-set evictions and invalidations, all taken in one cycle
    input logic        [InsertPorts-1:0] insert_valid_i,
    input sig_insert_t [InsertPorts-1:0] insert_i,

    // Flash clear
    input flash_t                      flash_i,
    input thread_state_t [Threads-1:0] thread_state_i,

    // Injection and errors
    input  logic                      inject_valid_i,
    // The tag copy mask is for the tag array only.
    // verilator lint_off UNUSEDSIGNAL
    input  inject_cmd_t               inject_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      inject_done_o,
    output logic        [Threads-1:0] parity_error_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SigBits = Cfg.SigBits;
  localparam int unsigned Hashes = 4;
  localparam int unsigned QuarterBits = SigBits / Hashes;
  localparam int unsigned HashBits = $clog2(QuarterBits);
  localparam int unsigned SigWordBits = 64;
  localparam int unsigned SigWords = SigBits / SigWordBits;
  localparam int unsigned PosBits = $clog2(SigBits);
  localparam int unsigned WordIndexBits = (SigWords > 1) ? $clog2(SigWords) : 1;
  localparam int unsigned ParityPos = SigWordBits;

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [SigBits-1:0] sig_t;
  typedef logic [SigWords-1:0] parity_t;
  typedef logic [WordIndexBits-1:0] word_index_t;

  if (SigBits < SigWordBits || SigBits % SigWordBits != 0 || QuarterBits != 2 ** HashBits) begin : gen_size_error
    $error("stv_sig_signature: SigBits %0d must be a power of two of at least 64", SigBits);
  end

  function automatic word_index_t word_of(pos_t pos);
    return word_index_t'(pos >> $clog2(SigWordBits));
  endfunction

  // ===========================================================================
  // Hashes
  // ===========================================================================

  typedef logic [HashBits-1:0] hash_t;

  hash_t [InsertPorts-1:0][Hashes-1:0] insert_hash;
  pos_t  [  TestPorts-1:0][Hashes-1:0] test_pos;

  for (genvar hash = 0; hash < Hashes; hash++) begin : gen_hash
    for (genvar port = 0; port < InsertPorts; port++) begin : gen_insert
      stv_h3_hash #(
          .KeyBits (LineAddrBits),
          .HashBits(HashBits),
          .Index   (hash)
      ) u_insert_hash (
          .key_i (insert_i[port].addr),
          .hash_o(insert_hash[port][hash])
      );
    end

    for (genvar port = 0; port < TestPorts; port++) begin : gen_port
      logic [HashBits-1:0] test_hash;

      stv_h3_hash #(
          .KeyBits (LineAddrBits),
          .HashBits(HashBits),
          .Index   (hash)
      ) u_test_hash (
          .key_i (test_addr_i[port]),
          .hash_o(test_hash)
      );

      assign test_pos[port][hash] = pos_t'(hash * QuarterBits) | pos_t'(test_hash);
    end
  end

  // ===========================================================================
  // Signature flops
  // ===========================================================================

  sig_t        [    Threads-1:0] sig_q;
  parity_t     [    Threads-1:0] parity_q;
  parity_t     [    Threads-1:0] word_error;
  logic        [    Threads-1:0] sig_error;
  logic        [    Threads-1:0] flash;
  logic        [    Threads-1:0] insert;
  logic        [    Threads-1:0] wanted;
  sig_t        [    Threads-1:0] set_mask;
  logic        [InsertPorts-1:0] insert_port;
  logic        [InsertPorts-1:0] inject_port;

  logic                          inject;
  thread_t                       inject_thread;
  word_index_t                   inject_word;
  logic        [SigWordBits-1:0] inject_data;
  logic                          inject_parity;

  // Parity of every word, every cycle
  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      for (int unsigned word = 0; word < SigWords; word++) begin
        word_error[thread][word] = ^{sig_q[thread][word*SigWordBits+:SigWordBits],
                                     parity_q[thread][word]};
      end
      sig_error[thread] = |word_error[thread];
    end
  end

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_flash
    assign flash[thread] = flash_i.commit[thread] || flash_i.rollback[thread];
  end

  // ===========================================================================
  // Insert register
  // ===========================================================================

  // Inserts wait one cycle here before they reach the signature, to keep the
  // tag read of an eviction off the parity update. A flash or a parity error
  // in the arrival cycle drops the thread, as it would have dropped a direct
  // write.
  logic  [InsertPorts-1:0][Threads-1:0] hold_thread_q;
  hash_t [InsertPorts-1:0][ Hashes-1:0] hold_hash_q;
  pos_t  [InsertPorts-1:0][ Hashes-1:0] hold_pos;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_thread_q <= '0;
      hold_hash_q   <= '0;
    end else begin
      for (int unsigned port = 0; port < InsertPorts; port++) begin
        hold_thread_q[port] <= insert_valid_i[port] ?
            insert_i[port].thread & ~flash & ~sig_error : '0;
        if (insert_valid_i[port]) begin
          hold_hash_q[port] <= insert_hash[port];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < InsertPorts; port++) begin
      for (int unsigned hash = 0; hash < Hashes; hash++) begin
        hold_pos[port][hash] = pos_t'(hash * QuarterBits) | pos_t'(hold_hash_q[port][hash]);
      end
    end
  end

  always_comb begin
    wanted = '0;
    for (int unsigned port = 0; port < InsertPorts; port++) begin
      wanted = wanted | hold_thread_q[port];
    end
  end

  always_comb begin
    set_mask = '0;
    for (int unsigned port = 0; port < InsertPorts; port++) begin
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        if (hold_thread_q[port][thread]) begin
          for (int unsigned hash = 0; hash < Hashes; hash++) begin
            set_mask[thread][hold_pos[port][hash]] = 1'b1;
          end
        end
      end
    end
  end

  // A flash at the same edge wins over an insert, which belongs to the
  // transaction that is ending.
  for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread_ctrl
    assign insert[thread] = wanted[thread] && !flash[thread] && !sig_error[thread];
  end

  // Injection goes into the lowest port and then the lowest thread written,
  // in the word of hash 0
  always_comb begin
    inject_thread = '0;
    inject_word   = '0;
    for (int unsigned port = 0; port < InsertPorts; port++) begin
      insert_port[port] = (hold_thread_q[port] & insert) != '0;
    end
    inject_port = insert_port & ~(insert_port - 1'b1);
    for (int unsigned port = 0; port < InsertPorts; port++) begin
      if (inject_port[port]) begin
        inject_thread = !(hold_thread_q[port][0] && insert[0]);
        inject_word   = word_of(hold_pos[port][0]);
      end
    end
  end

  // The done pulse leaves a flop, so the command is still offered in the
  // cycle after the flip and must not land a second time
  logic inject_done_q;

  assign inject = inject_valid_i && inject_i.target == INJ_SIG && |insert && !inject_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject;
    end
  end

  assign inject_done_o = inject_done_q;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SigWordBits; bit_index++) begin
      inject_data[bit_index] = (inject_i.bits[0] && int'(inject_i.pos0) == bit_index) ||
          (inject_i.bits[1] && int'(inject_i.pos1) == bit_index);
    end
    inject_parity = (inject_i.bits[0] && int'(inject_i.pos0) == ParityPos) ||
        (inject_i.bits[1] && int'(inject_i.pos1) == ParityPos);
  end

  // Insert with parity kept per word
  sig_t    [Threads-1:0] inserted_sig;
  parity_t [Threads-1:0] inserted_parity;

  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      for (int unsigned word = 0; word < SigWords; word++) begin
        logic [SigWordBits-1:0] old_word;
        logic [SigWordBits-1:0] new_word;
        logic                   new_parity;

        old_word   = sig_q[thread][word*SigWordBits+:SigWordBits];
        new_word   = old_word | set_mask[thread][word*SigWordBits+:SigWordBits];
        new_parity = parity_q[thread][word] ^ (^(new_word ^ old_word));
        if (inject && inject_thread == thread_t'(thread) && inject_word == word_index_t'(word)) begin
          new_word   = new_word ^ inject_data;
          new_parity = new_parity ^ inject_parity;
        end
        inserted_sig[thread][word*SigWordBits+:SigWordBits] = new_word;
        inserted_parity[thread][word] = new_parity;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_q    <= '0;
      parity_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        if (flash[thread]) begin
          sig_q[thread]    <= '0;
          parity_q[thread] <= '0;
        end else if (sig_error[thread]) begin
          // A thread still in its transaction gets every bit set, so nothing
          // is missed before its TXS_PARITY abort clears it. Sixty-four ones
          // have even parity.
          if (thread_state_i[thread].active && !thread_state_i[thread].doomed) begin
            sig_q[thread] <= '1;
          end else begin
            sig_q[thread] <= '0;
          end
          parity_q[thread] <= '0;
        end else if (insert[thread]) begin
          sig_q[thread]    <= inserted_sig[thread];
          parity_q[thread] <= inserted_parity[thread];
        end
      end
    end
  end

  assign parity_error_o = sig_error;

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Each test is answered from a flop, against the signature as it stands
  // after this edge: the flash, the parity reset, the held insert and any
  // injection of this cycle applied, and an insert arriving now counted. A
  // word with bad parity counts as a hit, so an upset never hides a conflict.
  logic [TestPorts-1:0][Threads-1:0] test_hit_d;
  logic [TestPorts-1:0][Threads-1:0] test_hit_q;
  logic                              inject_bad;

  assign inject_bad = (^inject_data) ^ inject_parity;

  logic       [TestPorts-1:0] test_valid_q;
  line_addr_t [TestPorts-1:0] test_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= '0;
      test_addr_q  <= '0;
    end else begin
      test_valid_q <= test_valid_i;
      for (int unsigned port = 0; port < TestPorts; port++) begin
        if (test_valid_i[port]) begin
          test_addr_q[port] <= test_addr_i[port];
        end
      end
    end
  end

  // The highest LatePorts insert ports come from stv_txs, which registers
  // them, so an invalidation in the cycle of a test lookup arrives only in
  // the answer cycle. Those inserts are matched by address because they
  // reach sig_q one edge too late.
  logic [TestPorts-1:0][Threads-1:0] test_arriving;

  always_comb begin
    test_arriving = '0;
    for (int unsigned port = 0; port < TestPorts; port++) begin
      for (int unsigned source = InsertPorts - LatePorts; source < InsertPorts; source++) begin
        if (insert_valid_i[source] && insert_i[source].addr == test_addr_q[port]) begin
          test_arriving[port] = test_arriving[port] | insert_i[source].thread;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < TestPorts; port++) begin
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        logic all_set;
        logic any_bad;

        all_set = 1'b1;
        any_bad = 1'b0;
        for (int unsigned hash = 0; hash < Hashes; hash++) begin
          pos_t        pos;
          word_index_t word;
          logic        bit_set;
          logic        word_bad;
          logic        arriving;

          pos      = test_pos[port][hash];
          word     = word_of(pos);
          bit_set  = sig_q[thread][pos];
          word_bad = word_error[thread][word];
          arriving = 1'b0;
          for (int unsigned source = 0; source < InsertPorts; source++) begin
            bit_set = bit_set || (hold_thread_q[source][thread] && hold_pos[source][hash] == pos);
            arriving = arriving || (insert_valid_i[source] && insert_i[source].thread[thread] &&
                                    insert_hash[source][hash] == pos[HashBits-1:0]);
          end
          if (inject && inject_thread == thread_t'(thread) && inject_word == word) begin
            bit_set  = bit_set ^ inject_data[pos[$clog2(SigWordBits)-1:0]];
            word_bad = word_bad ^ inject_bad;
          end
          all_set = all_set && (bit_set || arriving);
          any_bad = any_bad || word_bad;
        end

        if (flash[thread]) begin
          test_hit_d[port][thread] = 1'b0;
        end else if (sig_error[thread]) begin
          test_hit_d[port][thread] = thread_state_i[thread].active &&
              !thread_state_i[thread].doomed;
        end else begin
          test_hit_d[port][thread] = all_set || any_bad;
        end
        test_hit_d[port][thread] = test_hit_d[port][thread] && test_valid_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_hit_q <= '0;
    end else begin
      test_hit_q <= test_hit_d;
    end
  end

  // A late insert matched in the answer cycle is not in test_hit_q, so it is
  // added here. The match runs from the stv_txs insert port to the answer
  // under the split of that port. A flash in the answer cycle does not mask
  // it, as it does not mask test_hit_q, so no flash reaches the output.
  always_comb begin
    for (int unsigned port = 0; port < TestPorts; port++) begin
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        test_hit_o[port][thread] = test_hit_q[port][thread] ||
            (test_valid_q[port] && test_arriving[port][thread]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread_assert
    for (genvar port = 0; port < TestPorts; port++) begin : gen_port_assert
      for (genvar source = 0; source < InsertPorts; source++) begin : gen_source_assert
        a_insert_visible_next_test :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            insert_valid_i[source] && insert_i[source].thread[thread] && !flash[thread] &&
            !sig_error[thread] && test_valid_i[port] &&
            test_addr_i[port] == insert_i[source].addr |=> test_hit_o[port][thread]);

        a_insert_visible_later_test :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            insert_valid_i[source] && insert_i[source].thread[thread] && !flash[thread] &&
            !sig_error[thread] ##1 !flash[thread] && !sig_error[thread] && test_valid_i[port] &&
            test_addr_i[port] == $past(
            insert_i[source].addr
        ) |=> test_hit_o[port][thread]);
      end
    end

    a_flash_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flash[thread] |=> sig_q[thread] == '0 && parity_q[thread] == '0);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
