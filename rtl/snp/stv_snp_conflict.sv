// =============================================================================
// stv_snp_conflict.sv : Snoop conflict rules per thread
// =============================================================================

module stv_snp_conflict
  import stv_pkg::*;
(
    input  fab_snp_op_e                  op_i,
    input  logic                         line_valid_i,
    input  logic           [Threads-1:0] line_read_i,
    input  logic           [Threads-1:0] line_write_i,
    input  vb_lookup_rsp_t               vb_lookup_rsp_i,
    input  logic           [Threads-1:0] sig_hit_i,
    input  logic           [Threads-1:0] inflight_read_i,
    input  logic           [Threads-1:0] inflight_write_i,
    input  thread_state_t  [Threads-1:0] thread_state_i,
    input  flash_t                       flash_i,
    output logic           [Threads-1:0] conflict_o,
    output logic           [Threads-1:0] hold_o,
    output logic           [Threads-1:0] signature_only_o
);

  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      logic tracking;
      logic line_read;
      logic line_write;
      logic victim_write;
      logic read_like;
      logic write_like;

      // A thread whose transaction ends at this edge has nothing left to lose
      tracking = thread_state_i[thread].active && !thread_state_i[thread].doomed &&
          !flash_i.commit[thread] && !flash_i.rollback[thread];

      line_read = line_valid_i && line_read_i[thread];
      line_write = line_valid_i && line_write_i[thread];
      victim_write = vb_lookup_rsp_i.hit && !vb_lookup_rsp_i.committed &&
          (vb_lookup_rsp_i.owner == thread_t'(thread));

      read_like = line_read || sig_hit_i[thread] || inflight_read_i[thread];
      write_like = line_write || victim_write || inflight_write_i[thread];

      if (op_i == SNP_INV) begin
        conflict_o[thread] = tracking && (read_like || write_like);
      end else begin
        conflict_o[thread] = tracking && write_like;
      end

      hold_o[thread] = conflict_o[thread] && thread_state_i[thread].escalated &&
          !thread_state_i[thread].window_closed;

      signature_only_o[thread] = sig_hit_i[thread] && !line_read && !write_like &&
          !inflight_read_i[thread];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    assert final ((hold_o & ~conflict_o) == '0);
    assert final ((signature_only_o & ~sig_hit_i) == '0);
  end
`endif

endmodule
