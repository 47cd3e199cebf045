# =============================================================================
# Makefile : Silverton-HTM build, lint, test and sign-off targets
# =============================================================================

SHELL       := /bin/bash
SEED        ?= 11
JOBS        ?= $(shell nproc)
BUILD       := build
export TMPDIR := /tmp

RTL_F       := rtl/stv.f
TOP         := stv_top

.PHONY: all lint elab test coverage formal mutants model synth pnr gate clean

all: lint elab test

# -----------------------------------------------------------------------------
# Unit tests run by make test
# -----------------------------------------------------------------------------

UNIT_TESTS  :=

include dv/unit/common.mk
UNIT_TESTS  += unit-secded unit-h3 unit-ram

include dv/unit/fifo/fifo.mk
UNIT_TESTS  += unit-fifo

include dv/unit/miss_table/miss_table.mk
UNIT_TESTS  += unit-miss-table

include dv/unit/core/core.mk
UNIT_TESTS  += unit-core

include dv/unit/txs_abt/txs_abt.mk
UNIT_TESTS  += unit-txs-abt

include dv/unit/snp/snp.mk
UNIT_TESTS  += unit-snp

include dv/unit/mshr/mshr.mk
UNIT_TESTS  += unit-mshr

include dv/dv.mk
include dv/signoff.mk

# -----------------------------------------------------------------------------
# Lint of each shipped build
# -----------------------------------------------------------------------------

LINT_BUILDS := default layout

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP) \
	    $$( [ $$build = layout ] && echo "-DSTV_LAYOUT" ); \
	  echo "lint: slang $$build"; \
	  slang -q -f $(RTL_F) --top $(TOP) \
	    $$( [ $$build = layout ] && echo "-DSTV_LAYOUT" ); \
	done
	@echo "lint: clean"

# -----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

include model/model.mk

# -----------------------------------------------------------------------------
# Synthesis and layout on ASAP7, outside CI
# -----------------------------------------------------------------------------

include syn/syn.mk
include dv/gate/gate.mk

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

include formal/abt/abt.mk
include formal/mshr/mshr.mk

formal: formal-abt formal-mshr

clean:
	rm -rf $(BUILD) vstv
