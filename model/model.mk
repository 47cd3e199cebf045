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
# Runs: name, model, caches, lines, scenario, rule removed, expected result
# ----------------------------------------------------------------------------

# Each run fixes the size and scenario constants of its model and may set one
# rule constant false. A run expected to fail must find a counterexample.
MODEL_RUNS := \
  case_a_without_rule:stv_protocol:2:1:1:RULE_SHARER_KEPT:fail \
  case_b_without_rule:stv_protocol:2:2:3:RULE_WB_BUSY:fail \
  case_c_without_rule:stv_protocol:2:1:4:RULE_REPEAT:fail \
  timeout_without_hold:stv_protocol:2:1:4:RULE_ID_HOLD:fail \
  escalation:stv_protocol:3:1:0:-:pass \
  data:stv_protocol:3:1:1:-:pass \
  escalation_data:stv_protocol:2:1:2:-:pass \
  timeout:stv_protocol:2:1:4:-:pass \
  writeback:stv_protocol:2:2:3:-:pass \
  reset:stv_protocol:2:1:5:-:pass \
  upgrade_eviction:stv_protocol:3:1:1:RULE_UPGRADE_LINE_KEPT:pass \
  retry_without_writebacks:stv_escalation:3:2:2:-:pass \
  retry_one_line:stv_escalation:3:1:0:-:pass \
  retry_lost:stv_escalation:2:1:1:-:pass \
  pipeline:stv_pipeline:0:1:0:-:pass

.PHONY: model

model:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt-get install -y rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  set -- $$(echo "$$run" | tr ':' ' '); \
	  name=$$1; src=$$2; caches=$$3; lines=$$4; scenario=$$5; rule=$$6; expect=$$7; \
	  base=$(MODEL_BUILD)/$$name; \
	  edits="-e s/^\(\s*SCENARIO\s*:\s*\)[0-9]*;/\1$$scenario;/"; \
	  if [ "$$caches" != 0 ]; then edits="$$edits -e s/^\(\s*CACHE_COUNT\s*:\s*\)[0-9]*;/\1$$caches;/"; fi; \
	  edits="$$edits -e s/^\(\s*LINE_COUNT\s*:\s*\)[0-9]*;/\1$$lines;/"; \
	  if [ "$$rule" != - ]; then edits="$$edits -e s/^\(\s*$$rule\s*:\s*\)true;/\1false;/"; fi; \
	  sed $$edits $(MODEL_DIR)/$$src.m > $$base.m || exit 1; \
	  $(RUMUR) --threads $(MODEL_JOBS) --output $$base.c $$base.m || exit 1; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base $$base.c $(MODEL_LIBS) || exit 1; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) ./$$base > $$base.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(sed -n 's/^\s*\([0-9]*\) states,.*/\1/p' $$base.log); \
	  fired=$$(sed -n 's/^\s*[0-9]* states, \([0-9]*\) rules fired.*/\1/p' $$base.log); \
	  if [ $$rc = 124 ]; then \
	    reached=$$(grep -o '[0-9]* states explored' $$base.log | tail -n 1 | cut -d' ' -f1); \
	    echo "model $$name: FAIL, time limit of $(MODEL_LIMIT) s, $$reached states explored"; status=1; \
	  elif [ "$$expect" = pass ]; then \
	    if [ $$rc = 0 ] && grep -q "No error found" $$base.log; then \
	      echo "model $$name: pass, $$states states, $$fired rules fired, $$secs s"; \
	    else \
	      echo "model $$name: FAIL, see $$base.log ($$(grep -m1 -E 'failed|violated|deadlock|not hit|not covered' $$base.log | sed 's/^\s*//'))"; status=1; \
	    fi; \
	  else \
	    if [ $$rc != 0 ] && grep -q "error(s) found" $$base.log; then \
	      echo "model $$name: counterexample found as expected, $$states states, $$fired rules fired, $$secs s ($$(grep -m1 -E 'failed|violated|deadlock' $$base.log | sed 's/^\s*//'))"; \
	    else \
	      echo "model $$name: FAIL, no counterexample without $$rule"; status=1; \
	    fi; \
	  fi; \
	done; \
	exit $$status
