# ============================================================================
# model.mk  Murphi protocol and pipeline model checks
# ============================================================================

MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= build/model
RUMUR       ?= rumur
MODEL_CC    ?= cc
MODEL_CFLAGS = -O2 -mcx16
MODEL_LIBS   = -lpthread
MODEL_JOBS  ?= 2
MODEL_LIMIT ?= 300

# ----------------------------------------------------------------------------
# Runs: name, model, caches, lines, scenario, expected result
# ----------------------------------------------------------------------------

# Each protocol run fixes the size and scenario constants of the model. A run
# marked with a property name must fail on that property, because it checks a
# home node without one of the adopted rules.
MODEL_RUNS := \
  case_a_without_rule:stv_protocol:2:1:1:RULE_SHARER_KEPT \
  case_b_without_rule:stv_protocol:2:2:3:RULE_WB_BUSY \
  case_c_without_rule:stv_protocol:2:1:4:RULE_REPEAT \
  escalation:stv_protocol:3:1:0:pass \
  data:stv_protocol:3:1:1:pass \
  escalation_data:stv_protocol:2:1:2:pass \
  timeout:stv_protocol:2:1:4:pass \
  writeback:stv_protocol:2:2:3:pass \
  reset:stv_protocol:2:1:5:pass \
  pipeline:stv_pipeline:0:1:0:pass

.PHONY: model

model:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt-get install -y rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  set -- $$(echo "$$run" | tr ':' ' '); \
	  name=$$1; src=$$2; caches=$$3; lines=$$4; scenario=$$5; expect=$$6; \
	  base=$(MODEL_BUILD)/$$name; \
	  edits="-e s/^\(\s*SCENARIO\s*:\s*\)[0-9]*;/\1$$scenario;/"; \
	  if [ "$$caches" != 0 ]; then edits="$$edits -e s/^\(\s*CACHE_COUNT\s*:\s*\)[0-9]*;/\1$$caches;/"; fi; \
	  edits="$$edits -e s/^\(\s*LINE_COUNT\s*:\s*\)[0-9]*;/\1$$lines;/"; \
	  if [ "$$expect" != pass ]; then edits="$$edits -e s/^\(\s*$$expect\s*:\s*\)true;/\1false;/"; fi; \
	  sed $$edits $(MODEL_DIR)/$$src.m > $$base.m || exit 1; \
	  $(RUMUR) --threads $(MODEL_JOBS) --output $$base.c $$base.m || exit 1; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base $$base.c $(MODEL_LIBS) || exit 1; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) ./$$base > $$base.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(sed -n 's/^\s*\([0-9]*\) states,.*/\1/p' $$base.log); \
	  if [ $$rc = 124 ]; then \
	    echo "model $$name: FAIL, time limit of $(MODEL_LIMIT) s"; status=1; \
	  elif [ "$$expect" = pass ]; then \
	    if [ $$rc = 0 ] && grep -q "No error found" $$base.log; then \
	      echo "model $$name: pass, $$states states, $$secs s"; \
	    else \
	      echo "model $$name: FAIL, see $$base.log"; status=1; \
	    fi; \
	  else \
	    if [ $$rc != 0 ] && grep -q "error(s) found" $$base.log; then \
	      echo "model $$name: counterexample found as expected, $$secs s ($$(grep -m1 -E 'failed|violated|deadlock' $$base.log | sed 's/^\s*//'))"; \
	    else \
	      echo "model $$name: FAIL, no counterexample without $$expect"; status=1; \
	    fi; \
	  fi; \
	done; \
	exit $$status
