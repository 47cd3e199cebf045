# =============================================================================
# fifo.mk : unit test of stv_fifo
# =============================================================================

FIFO_BUILD     := build/common/fifo
FIFO_SEED      ?= $(or $(SEED),11)
FIFO_VERILATOR ?= verilator
FIFO_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert -Wall -j 2 \
                  --x-assign unique --x-initial unique
FIFO_RUNFLAGS  := +verilator+seed+$(FIFO_SEED) +verilator+rand+reset+2 +verilator+quiet

FIFO_SRC := rtl/common/stv_fifo.sv \
            dv/unit/fifo/tb_fifo_check.sv \
            dv/unit/fifo/tb_fifo.sv

$(FIFO_BUILD)/test_fifo: $(FIFO_SRC) dv/unit/fifo/fifo.mk
	@mkdir -p $(@D)
	$(FIFO_VERILATOR) $(FIFO_VFLAGS) --top-module tb_fifo --Mdir $(@D) -o $(@F) $(FIFO_SRC)

.PHONY: unit-fifo

# An assertion stops the run with a non-zero status, so it fails the target
unit-fifo:
	@mkdir -p $(FIFO_BUILD)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(FIFO_BUILD)/test_fifo \
	  > $(FIFO_BUILD).log 2>&1 \
	  || { tail -20 $(FIFO_BUILD).log; echo "FAIL unit-fifo (build)"; exit 1; }
	@$(FIFO_BUILD)/test_fifo $(FIFO_RUNFLAGS)
