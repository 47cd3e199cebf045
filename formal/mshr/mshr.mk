# =============================================================================
# mshr.mk : proof that no two MSHRs hold one line
# =============================================================================

MSHR_FORMAL_BUILD := build/miss/formal

.PHONY: formal-mshr

# k-induction at the formal configuration (2 MSHRs), so the proof is
# unbounded. The bmc task runs the same property for 24 cycles from reset,
# and the cover task shows that every MSHR can be busy at once.
formal-mshr:
	@mkdir -p $(MSHR_FORMAL_BUILD)
	@cp formal/mshr/mshr.sby formal/mshr/formal_mshr.sv $(MSHR_FORMAL_BUILD)/
	@cd $(MSHR_FORMAL_BUILD) && TMPDIR=/tmp sby -f mshr.sby > sby.log 2>&1 \
	  && echo "PASS formal-mshr" \
	  || { tail -20 sby.log; echo "FAIL formal-mshr"; exit 1; }
