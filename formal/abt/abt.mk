# =============================================================================
# abt.mk : Commit atomicity proof of stv_abt and stv_txs
# =============================================================================

FORMAL_ABT_BUILD ?= build/formal/abt
FORMAL_ABT_TIME  ?= 900

.PHONY: formal-abt

# The prove task is unbounded (abc pdr). The cover task shows that commits and
# rollbacks of W lines are reachable, so the proof is not vacuous.
formal-abt:
	@mkdir -p $(FORMAL_ABT_BUILD)
	@status=0; for task in prove cover; do \
	  rm -rf $(FORMAL_ABT_BUILD)/$$task; \
	  (cd formal/abt && TMPDIR=/tmp timeout $(FORMAL_ABT_TIME) \
	    sby -f -d $(CURDIR)/$(FORMAL_ABT_BUILD)/$$task abt.sby $$task) \
	    > $(FORMAL_ABT_BUILD)/$$task.log 2>&1; \
	  if grep -q 'DONE (PASS' $(FORMAL_ABT_BUILD)/$$task.log; then \
	    echo "PASS formal-abt $$task"; \
	  else \
	    grep -E 'failed assertion|ERROR|unreached' $(FORMAL_ABT_BUILD)/$$task.log | head -5; \
	    echo "FAIL formal-abt $$task"; status=1; \
	  fi; \
	done; exit $$status
