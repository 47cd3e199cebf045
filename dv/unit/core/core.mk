# =============================================================================
# core.mk : Smoke test of the load and store pipes with the data array
# =============================================================================

CORE_BUILD  := build/core
CORE_SEEDS  := 11 12 13
# The testbench models keep their state in blocking assignments inside
# clocked processes, share the error count between processes and leave
# fields of the DUT structs unread, and test the reset as a condition; the
# RTL itself is linted by make lint.
CORE_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -Wall -j 2 \
               --x-assign unique --x-initial unique -Wno-DECLFILENAME -Wno-UNUSEDPARAM \
               -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-MULTIDRIVEN -Wno-MULTIDRIVENPROC \
               -Wno-SYNCASYNCNET

CORE_SRC := rtl/common/stv_pkg.sv \
            rtl/common/stv_secded_pkg.sv \
            rtl/common/stv_secded_enc.sv \
            rtl/common/stv_secded_dec.sv \
            rtl/common/stv_ram_1rw.sv \
            $(filter rtl/req/% rtl/data/%,$(shell sed -e 's://.*::' -e '/^[-+]/d' rtl/stv.f)) \
            dv/unit/core/tb_core.sv

$(CORE_BUILD)/obj/tb_core: $(CORE_SRC) dv/unit/core/core.mk
	@mkdir -p $(@D)
	verilator $(CORE_VFLAGS) --top-module tb_core --Mdir $(@D) -o $(@F) $(CORE_SRC) \
	  > $(CORE_BUILD)/build.log 2>&1 || { tail -30 $(CORE_BUILD)/build.log; exit 1; }

.PHONY: unit-core

# The random part runs at three fixed seeds
unit-core: $(CORE_BUILD)/obj/tb_core
	@result=0; \
	for seed in $(CORE_SEEDS); do \
	  log=$(CORE_BUILD)/run.$$seed.log; \
	  $(CORE_BUILD)/obj/tb_core +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1; status=$$?; \
	  echo "unit-core seed $$seed"; \
	  grep -E '^(PASS|FAIL|unit-core)' $$log | head -40; \
	  grep -q '^PASS unit-core' $$log && [ $$status -eq 0 ] \
	  || { grep -m5 -E 'Assertion|%Error' $$log; echo "FAIL unit-core seed $$seed"; result=1; }; \
	done; \
	exit $$result
