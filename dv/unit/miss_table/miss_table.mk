# =============================================================================
# miss_table.mk : unit test of the load miss table
# =============================================================================

MISS_TABLE_BUILD     := build/req/miss_table
MISS_TABLE_SEED      ?= $(or $(SEED),11)
MISS_TABLE_VERILATOR ?= verilator
MISS_TABLE_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
                        -Wno-UNUSEDPARAM -j 2 --x-assign unique --x-initial unique
MISS_TABLE_RUNFLAGS  := +verilator+seed+$(MISS_TABLE_SEED) +verilator+rand+reset+2

MISS_TABLE_SRC := rtl/common/stv_pkg.sv \
                  rtl/req/stv_req_miss_table.sv \
                  dv/unit/miss_table/tb_miss_table.sv

$(MISS_TABLE_BUILD)/test_miss_table: $(MISS_TABLE_SRC) dv/unit/miss_table/miss_table.mk
	@mkdir -p $(@D)
	$(MISS_TABLE_VERILATOR) $(MISS_TABLE_VFLAGS) --top-module tb_miss_table --Mdir $(@D) \
	  -o $(@F) $(MISS_TABLE_SRC)

.PHONY: unit-miss-table

# An assertion stops the run with a non-zero status, so it fails the target
unit-miss-table:
	@mkdir -p $(MISS_TABLE_BUILD)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(MISS_TABLE_BUILD)/test_miss_table > $(MISS_TABLE_BUILD).log 2>&1 \
	  || { tail -20 $(MISS_TABLE_BUILD).log; echo "FAIL unit-miss-table (build)"; exit 1; }
	@$(MISS_TABLE_BUILD)/test_miss_table $(MISS_TABLE_RUNFLAGS)
