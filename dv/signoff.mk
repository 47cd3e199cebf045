# =============================================================================
# signoff.mk : coverage and mutant targets
# =============================================================================

SIGNOFF_BUILD    := build/signoff
COV_DIR          := $(SIGNOFF_BUILD)/coverage
COV_OBJ          := $(COV_DIR)/obj
COV_TARGET       ?= 90
COV_MIN_COVERS   ?= 1
COV_JOBS         ?= 4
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
# Every test of the list runs once at SEED, COV_JOBS at a time. A run that
# crashes, times out or leaves no data fails, and so does each of the line,
# branch and cover property checks that misses its mark. The target ends with
# `N passed, N failed`.
coverage: $(COV_DIR)/vstv-cov
	@dv/coverage/run_all.sh $(COV_DIR) $(SEED) $(COV_JOBS) $(COV_TEST_TIMEOUT) $(COV_TARGET) \
	  $(COV_MIN_COVERS) $(COV_EXCLUSIONS) $(DV_TESTS)

# =============================================================================
# Mutants
# =============================================================================
# The rows of the units in MUTANT_UNITS, each on its own copy of the tree
mutants:
	python3 scripts/mutants.py run --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
	  --build-jobs $(MUTANT_BUILD) \
	  --work $(CURDIR)/$(MUTANT_WORK)

.PHONY: coverage mutants
