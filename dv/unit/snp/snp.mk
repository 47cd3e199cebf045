# ==============================================================================
# snp.mk : unit test of the snoop pipe, signatures and victim buffer
# ==============================================================================

SNP_BUILD     := build/snoop/unit
SNP_SEED      ?= $(or $(SEED),11)
SNP_VERILATOR ?= verilator
SNP_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal -j 2 \
                 --x-assign unique --x-initial unique
SNP_RUNFLAGS  := +verilator+rand+reset+2 +verilator+error+limit+1000
# The snoop tests at both configurations run at three fixed seeds
SNP_SEEDS     := 11 12 13

SNP_SRC := rtl/common/stv_pkg.sv \
           rtl/common/stv_secded_pkg.sv \
           rtl/common/stv_h3_table_pkg.sv \
           rtl/common/stv_ram_1rw.sv \
           rtl/common/stv_secded_enc.sv \
           rtl/common/stv_secded_dec.sv \
           rtl/common/stv_h3_hash.sv \
           rtl/sig/stv_sig_signature.sv \
           rtl/sig/stv_sig_victim.sv \
           rtl/sig/stv_sig.sv \
           rtl/snp/stv_snp_conflict.sv \
           rtl/snp/stv_snp.sv \
           dv/unit/snp/tb_snp.sv

SNP_RAS_SRC := rtl/common/stv_pkg.sv \
               rtl/ras/stv_ras_counters.sv \
               rtl/ras/stv_ras.sv \
               dv/unit/snp/tb_ras.sv

$(SNP_BUILD)/test_snp: $(SNP_SRC) dv/unit/snp/snp.mk
	@mkdir -p $(@D)
	$(SNP_VERILATOR) $(SNP_VFLAGS) --top-module tb_snp --Mdir $(@D) -o $(@F) $(SNP_SRC)

# The same test at the formal configuration: 2 snoop entries, 2 victim
# entries and a 64-bit signature
$(SNP_BUILD)-small/test_snp: $(SNP_SRC) dv/unit/snp/snp.mk
	@mkdir -p $(@D)
	$(SNP_VERILATOR) $(SNP_VFLAGS) -DTB_SNP_FORMAL_CFG --top-module tb_snp --Mdir $(@D) \
	  -o $(@F) $(SNP_SRC)

$(SNP_BUILD)-ras/test_ras: $(SNP_RAS_SRC) dv/unit/snp/snp.mk
	@mkdir -p $(@D)
	$(SNP_VERILATOR) $(SNP_VFLAGS) --top-module tb_ras --Mdir $(@D) -o $(@F) $(SNP_RAS_SRC)

.PHONY: unit-snp

unit-snp:
	@mkdir -p $(SNP_BUILD)
	@$(MAKE) --no-print-directory -j1 -f $(firstword $(MAKEFILE_LIST)) $(SNP_BUILD)/test_snp \
	  $(SNP_BUILD)-small/test_snp $(SNP_BUILD)-ras/test_ras \
	  > $(SNP_BUILD)/build.log 2>&1 \
	  || { tail -30 $(SNP_BUILD)/build.log; echo "FAIL unit-snp (build)"; exit 1; }
	@status=0; \
	for seed in $(SNP_SEEDS); do \
	  for size in full small; do \
	    binary=$(SNP_BUILD)/test_snp; \
	    [ $$size = small ] && binary=$(SNP_BUILD)-small/test_snp; \
	    log=$(SNP_BUILD)/$$size.$$seed.log; \
	    $$binary +seed=$$seed +verilator+seed+$$seed $(SNP_RUNFLAGS) > $$log 2>&1; \
	    grep -E '^(PASS|FAIL)' $$log; \
	    if grep -q '%Error' $$log; then \
	      echo "FAIL unit-snp $$size seed $$seed (assertion, see $$log)"; status=1; \
	    elif ! grep -q '^PASS tb_snp' $$log; then \
	      echo "FAIL unit-snp $$size seed $$seed (see $$log)"; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status
	@$(SNP_BUILD)-ras/test_ras +seed=$(SNP_SEED) +verilator+seed+$(SNP_SEED) $(SNP_RUNFLAGS) \
	  | tee $(SNP_BUILD)/ras.log
	@! grep -q '%Error' $(SNP_BUILD)/ras.log || { echo "FAIL unit-snp (ras assertion)"; exit 1; }
	@grep -q '^PASS tb_ras' $(SNP_BUILD)/ras.log
