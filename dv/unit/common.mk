# =============================================================================
# common.mk : unit tests of the shared building blocks
# =============================================================================

COMMON_BUILD     := build/common
COMMON_SEED      ?= $(or $(SEED),11)
COMMON_VERILATOR ?= verilator
COMMON_VFLAGS    := --assert -Wall -j 2 --x-assign unique --x-initial unique
COMMON_CFLAGS    := -CFLAGS "-O2 -std=c++17"
COMMON_RUNFLAGS  := +verilator+seed+$(COMMON_SEED) +verilator+rand+reset+2 +verilator+quiet

COMMON_SECDED_SRC := rtl/common/stv_secded_pkg.sv \
                     rtl/common/stv_secded_enc.sv \
                     rtl/common/stv_secded_dec.sv \
                     dv/unit/secded/tb_secded.sv \
                     dv/unit/secded/test_secded.cpp

COMMON_H3_SRC := rtl/common/stv_h3_table_pkg.sv \
                 rtl/common/stv_h3_hash.sv \
                 dv/unit/h3/tb_h3.sv \
                 dv/unit/h3/test_h3.cpp

COMMON_RAM_SRC := rtl/common/stv_ram_1rw.sv \
                  rtl/common/stv_ram_1r1w.sv \
                  rtl/common/stv_credit_counter.sv \
                  rtl/common/stv_rst_sync.sv \
                  dv/unit/ram/tb_ram_1rw_check.sv \
                  dv/unit/ram/tb_ram_1r1w_check.sv \
                  dv/unit/ram/tb_credit_check.sv \
                  dv/unit/ram/tb_rst_sync_check.sv \
                  dv/unit/ram/tb_ram.sv

COMMON_MACRO_SRC := $(wildcard dv/unit/ram/macros/*.sv)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

$(COMMON_BUILD)/secded/test_secded: $(COMMON_SECDED_SRC)
	@mkdir -p $(@D)
	$(COMMON_VERILATOR) --cc --exe --build $(COMMON_VFLAGS) $(COMMON_CFLAGS) \
	  --top-module tb_secded --Mdir $(@D) -o $(@F) $^

$(COMMON_BUILD)/h3/test_h3: $(COMMON_H3_SRC)
	@mkdir -p $(@D)
	$(COMMON_VERILATOR) --cc --exe --build $(COMMON_VFLAGS) $(COMMON_CFLAGS) \
	  --top-module tb_h3 --Mdir $(@D) -o $(@F) $^

$(COMMON_BUILD)/ram/model/test_ram: $(COMMON_RAM_SRC)
	@mkdir -p $(@D)
	$(COMMON_VERILATOR) --binary --timing --timescale 1ns/1ps $(COMMON_VFLAGS) \
	  --top-module tb_ram --Mdir $(@D) -o $(@F) $^

# The ASAP7 build swaps the behavioural arrays for the macro tiling, with our
# own models of the macros.
$(COMMON_BUILD)/ram/asap7/test_ram: $(COMMON_RAM_SRC) $(COMMON_MACRO_SRC)
	@mkdir -p $(@D)
	$(COMMON_VERILATOR) --binary --timing --timescale 1ns/1ps $(COMMON_VFLAGS) \
	  -DSTV_ASAP7 --top-module tb_ram --Mdir $(@D) -o $(@F) $^

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

.PHONY: unit-secded unit-h3 unit-ram unit-common

COMMON_SUBMAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

unit-secded:
	@mkdir -p $(COMMON_BUILD)
	@$(COMMON_SUBMAKE) $(COMMON_BUILD)/secded/test_secded > $(COMMON_BUILD)/secded.log 2>&1 \
	  || { tail -20 $(COMMON_BUILD)/secded.log; echo "FAIL unit-secded (build)"; exit 1; }
	@$(COMMON_BUILD)/secded/test_secded $(COMMON_SEED)

unit-h3:
	@mkdir -p $(COMMON_BUILD)
	@$(COMMON_SUBMAKE) $(COMMON_BUILD)/h3/test_h3 > $(COMMON_BUILD)/h3.log 2>&1 \
	  || { tail -20 $(COMMON_BUILD)/h3.log; echo "FAIL unit-h3 (build)"; exit 1; }
	@$(COMMON_BUILD)/h3/test_h3 $(COMMON_SEED)

unit-ram:
	@mkdir -p $(COMMON_BUILD)
	@$(COMMON_SUBMAKE) $(COMMON_BUILD)/ram/model/test_ram $(COMMON_BUILD)/ram/asap7/test_ram \
	  > $(COMMON_BUILD)/ram.log 2>&1 \
	  || { tail -20 $(COMMON_BUILD)/ram.log; echo "FAIL unit-ram (build)"; exit 1; }
	@$(COMMON_BUILD)/ram/model/test_ram $(COMMON_RUNFLAGS)
	@$(COMMON_BUILD)/ram/asap7/test_ram $(COMMON_RUNFLAGS)

unit-common: unit-secded unit-h3 unit-ram
