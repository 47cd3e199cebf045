# =============================================================================
# signoff.mk : coverage and mutant targets
# =============================================================================

SIGNOFF_BUILD    := build/signoff
COV_DIR          := $(SIGNOFF_BUILD)/coverage
COV_OBJ          := $(COV_DIR)/obj
COV_DAT          := $(COV_DIR)/dat
COV_TARGET       ?= 90
COV_MIN_COVERS   ?= 1
COV_JOBS         ?= $(shell nproc)
COV_TEST_TIMEOUT ?= 900
COV_EXCLUSIONS   := dv/coverage/exclusions.txt

MUTANT_UNITS     ?= req data tag txs abt sig mshr wb fab snp ras
MUTANT_JOBS      ?= 2
MUTANT_BUILD     ?= 1
MUTANT_WORK      := $(SIGNOFF_BUILD)/mutants

# =============================================================================
# Coverage build
# =============================================================================
# The harness sources and flags of dv.mk, with line and user coverage, and
# the Dut destructor wrapped so that each run writes its data file.
COV_WRAP := -LDFLAGS "-Wl,--wrap=_ZN3stv3DutD1Ev"

$(COV_DIR)/vstv-cov: $(DV_RTL_DEPS) $(DV_TB_SRCS) $(DV_CPP_SRCS) $(DV_CPP_HDRS) \
                     dv/coverage/coverage_write.cpp dv/dv.mk dv/signoff.mk
	@mkdir -p $(COV_OBJ)
	verilator $(DV_VFLAGS) --coverage-line --coverage-user $(COV_WRAP) \
	  -Mdir $(COV_OBJ) -o vstv-cov \
	  $(DV_RTL_ARGS) $(DV_TB_SRCS) \
	  $(addprefix $(CURDIR)/,$(DV_CPP_SRCS) dv/coverage/coverage_write.cpp) \
	  > $(COV_DIR)/verilator.log 2>&1 || { tail -40 $(COV_DIR)/verilator.log; exit 1; }
	cp $(COV_OBJ)/vstv-cov $@

# =============================================================================
# Coverage runs
# =============================================================================
# Every test of the list runs once at SEED. A failing test still gives its
# data, but a run that crashes, times out or leaves no data fails the target.
coverage: $(COV_DIR)/vstv-cov
	@rm -rf $(COV_DAT)
	@mkdir -p $(COV_DAT)
	@printf '%s\n' $(DV_TESTS) | xargs -P $(COV_JOBS) -I{} \
	  dv/coverage/run_test.sh $(COV_DIR)/vstv-cov {} $(SEED) $(COV_TEST_TIMEOUT) $(COV_DAT); \
	  status=$$?; \
	  verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DAT)/*.dat \
	    > $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	  python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	    --target $(COV_TARGET) --min-covers $(COV_MIN_COVERS) \
	    --tests $(words $(DV_TESTS)) --runs $(COV_DAT) \
	    --annotate $(COV_DIR)/uncovered.txt; \
	  report=$$?; \
	  [ $$status -eq 0 ] || echo "coverage: FAIL, a run crashed, timed out or left no data"; \
	  [ $$status -eq 0 ] && [ $$report -eq 0 ]

# =============================================================================
# Mutants
# =============================================================================
# The rows of the units in MUTANT_UNITS, each on its own copy of the tree
mutants:
	python3 scripts/mutants.py run --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
	  --build-jobs $(MUTANT_BUILD) \
	  --work $(CURDIR)/$(MUTANT_WORK)

.PHONY: coverage mutants
