# =============================================================================
# txs_abt.mk : Unit test of the tag, state and abort units
# =============================================================================

TXS_ABT_BUILD := build/unit/txs_abt
TXS_ABT_SEEDS ?= 11 12 13 23 57
TXS_ABT_CYCLES ?= 20000

TXS_ABT_SRC := rtl/common/stv_pkg.sv \
               rtl/common/stv_ram_1r1w.sv \
               rtl/tag/stv_tag_copy.sv \
               rtl/tag/stv_tag_plru.sv \
               rtl/tag/stv_tag_victim.sv \
               rtl/tag/stv_tag_hit.sv \
               rtl/tag/stv_tag_repair.sv \
               rtl/tag/stv_tag.sv \
               rtl/txs/stv_txs_capacity.sv \
               rtl/txs/stv_txs_first.sv \
               rtl/txs/stv_txs_locate.sv \
               rtl/txs/stv_txs_lookup.sv \
               rtl/txs/stv_txs.sv \
               rtl/abt/stv_abt_token.sv \
               rtl/abt/stv_abt_thread.sv \
               rtl/abt/stv_abt.sv \
               dv/unit/txs_abt/tb_txs_abt.sv

TXS_ABT_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
                  -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -j 2 \
                  --x-assign unique --x-initial unique \
                  -Idv/unit/txs_abt -CFLAGS "-O2"

$(TXS_ABT_BUILD)/tb_txs_abt: $(TXS_ABT_SRC) dv/unit/txs_abt/tb_txs_abt_tests.svh
	@mkdir -p $(@D)
	verilator $(TXS_ABT_VFLAGS) --top-module tb_txs_abt --Mdir $(@D) -o $(@F) $(TXS_ABT_SRC)

.PHONY: unit-txs-abt

# One run per seed; any FAIL, crash or missing PASS line fails the target
unit-txs-abt:
	@mkdir -p $(TXS_ABT_BUILD)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(TXS_ABT_BUILD)/tb_txs_abt > $(TXS_ABT_BUILD)/build.log 2>&1 \
	  || { tail -20 $(TXS_ABT_BUILD)/build.log; echo "FAIL unit-txs-abt (build)"; exit 1; }
	@status=0; for seed in $(TXS_ABT_SEEDS); do \
	  $(TXS_ABT_BUILD)/tb_txs_abt +seed=$$seed +cycles=$(TXS_ABT_CYCLES) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(TXS_ABT_BUILD)/seed$$seed.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q '^PASS unit-txs-abt' $(TXS_ABT_BUILD)/seed$$seed.log; then \
	    echo "PASS unit-txs-abt seed $$seed"; \
	  else \
	    grep -m 20 -E '^(ERROR|%Error|FAIL)' $(TXS_ABT_BUILD)/seed$$seed.log; \
	    echo "FAIL unit-txs-abt seed $$seed"; status=1; \
	  fi; \
	done; exit $$status
