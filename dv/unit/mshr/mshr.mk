# =============================================================================
# mshr.mk : unit test of the miss unit, writeback buffer and fabric port
# =============================================================================

MSHR_BUILD     := build/miss/unit
MSHR_SEED      ?= $(or $(SEED),11)
MSHR_VERILATOR ?= verilator
# Package constants serve every unit, so the ones a unit leaves unused are
# not reported here.
MSHR_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal \
                  -Wno-UNUSEDPARAM -j 2 \
                  --x-assign unique --x-initial unique --output-split 5000 --output-split-cfuncs 500 \
                  -Idv/unit/mshr -CFLAGS -O1
MSHR_RUNFLAGS  := +verilator+rand+reset+2
MSHR_TESTS     := coalesce full store_join upgrade_data wb_wait wb_poll_busy wb_poll_rotate tracked retry resend timeout reset \
                  wb_fair id_rest rest_new_miss reset_start upgrade_lost upgrade_meets_invalidate \
                  random random_tx random_vb random_rate
# The random tests, and the directed ones whose stimulus is the flops' random
# start values, run at three fixed seeds. Each run seeds the simulator too.
MSHR_RANDOM_SEEDS := 11 12 13
MSHR_SEEDED_TESTS := wb_wait reset_start

MSHR_SRC := rtl/common/stv_pkg.sv \
            rtl/common/stv_secded_pkg.sv \
            rtl/common/stv_ram_1r1w.sv \
            rtl/common/stv_secded_enc.sv \
            rtl/common/stv_secded_dec.sv \
            rtl/common/stv_credit_counter.sv \
            rtl/mshr/stv_mshr_pkg.sv \
            rtl/mshr/stv_mshr_alloc.sv \
            rtl/mshr/stv_mshr_file.sv \
            rtl/mshr/stv_mshr_wake.sv \
            rtl/mshr/stv_mshr_victim.sv \
            rtl/mshr/stv_mshr_install_write.sv \
            rtl/mshr/stv_mshr_install_seq.sv \
            rtl/mshr/stv_mshr_install.sv \
            rtl/mshr/stv_mshr_copy.sv \
            rtl/mshr/stv_mshr.sv \
            rtl/wb/stv_wb.sv \
            rtl/fab/stv_fab_track.sv \
            rtl/fab/stv_fab.sv \
            dv/unit/mshr/tb_mshr.sv
MSHR_INC := dv/unit/mshr/tb_mshr_base.svh

$(MSHR_BUILD)/test_mshr: $(MSHR_SRC) $(MSHR_INC) dv/unit/mshr/mshr.mk
	@mkdir -p $(@D)
	$(MSHR_VERILATOR) $(MSHR_VFLAGS) --top-module tb_mshr --Mdir $(@D) -o $(@F) $(MSHR_SRC)

# Fills of other sets past installs that wait in a held set
MSHR_HELD_BUILD := $(MSHR_BUILD)/held
MSHR_HELD_SRC   := $(filter-out dv/unit/mshr/tb_mshr.sv,$(MSHR_SRC)) dv/unit/mshr/tb_mshr_held.sv

$(MSHR_HELD_BUILD)/test_mshr_held: $(MSHR_HELD_SRC) $(MSHR_INC) dv/unit/mshr/mshr.mk
	@mkdir -p $(@D)
	$(MSHR_VERILATOR) $(MSHR_VFLAGS) --top-module tb_mshr_held --Mdir $(@D) -o $(@F) $(MSHR_HELD_SRC)

# The clean copy engine alone, with a line error mark at each offset
MSHR_COPY_BUILD := $(MSHR_BUILD)/copy
MSHR_COPY_SRC   := rtl/common/stv_pkg.sv \
                   rtl/mshr/stv_mshr_copy.sv \
                   dv/unit/mshr/tb_mshr_copy.sv

$(MSHR_COPY_BUILD)/test_mshr_copy: $(MSHR_COPY_SRC) $(MSHR_INC) dv/unit/mshr/mshr.mk
	@mkdir -p $(@D)
	$(MSHR_VERILATOR) $(MSHR_VFLAGS) --top-module tb_mshr_copy --Mdir $(@D) -o $(@F) $(MSHR_COPY_SRC)

# The copy engine and the writeback buffer, with the mark at each stage of a
# copy
MSHR_WB_COPY_BUILD := $(MSHR_BUILD)/wb_copy
MSHR_WB_COPY_SRC   := rtl/common/stv_pkg.sv \
                      rtl/common/stv_secded_pkg.sv \
                      rtl/common/stv_ram_1r1w.sv \
                      rtl/common/stv_secded_enc.sv \
                      rtl/common/stv_secded_dec.sv \
                      rtl/mshr/stv_mshr_copy.sv \
                      rtl/wb/stv_wb.sv \
                      dv/unit/mshr/tb_wb_copy.sv

$(MSHR_WB_COPY_BUILD)/test_wb_copy: $(MSHR_WB_COPY_SRC) $(MSHR_INC) dv/unit/mshr/mshr.mk
	@mkdir -p $(@D)
	$(MSHR_VERILATOR) $(MSHR_VFLAGS) --top-module tb_wb_copy --Mdir $(@D) -o $(@F) $(MSHR_WB_COPY_SRC)

.PHONY: unit-mshr

# Each run prints one PASS or FAIL line. An assertion message or a missing
# PASS line fails the target.
# One directed bench run: log name, binary, module name in its PASS line
define mshr_run
log=$(MSHR_BUILD)/$(1).log; \
timeout 300 $(2) $(MSHR_RUNFLAGS) > $$log 2>&1; \
if grep -q '%Error' $$log; then \
  echo "FAIL unit-mshr $(1) (assertion, see $$log)"; status=1; \
elif grep -q "^PASS $(3)" $$log; then \
  grep "^PASS $(3)" $$log; \
else \
  grep "^FAIL $(3)" $$log || echo "FAIL unit-mshr $(1) (no result, see $$log)"; \
  status=1; \
fi;
endef

unit-mshr:
	@mkdir -p $(MSHR_BUILD)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MSHR_BUILD)/test_mshr \
	  > $(MSHR_BUILD)/build.log 2>&1 \
	  || { tail -30 $(MSHR_BUILD)/build.log; echo "FAIL unit-mshr (build)"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MSHR_COPY_BUILD)/test_mshr_copy \
	  > $(MSHR_BUILD)/build_copy.log 2>&1 \
	  || { tail -30 $(MSHR_BUILD)/build_copy.log; echo "FAIL unit-mshr (copy build)"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MSHR_WB_COPY_BUILD)/test_wb_copy \
	  > $(MSHR_BUILD)/build_wb_copy.log 2>&1 \
	  || { tail -30 $(MSHR_BUILD)/build_wb_copy.log; echo "FAIL unit-mshr (wb copy build)"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MSHR_HELD_BUILD)/test_mshr_held \
	  > $(MSHR_BUILD)/build_held.log 2>&1 \
	  || { tail -30 $(MSHR_BUILD)/build_held.log; echo "FAIL unit-mshr (held build)"; exit 1; }
	@status=0; \
	$(call mshr_run,held_set,$(MSHR_HELD_BUILD)/test_mshr_held,tb_mshr_held) \
	$(call mshr_run,marked_copy,$(MSHR_COPY_BUILD)/test_mshr_copy,tb_mshr_copy) \
	$(call mshr_run,copy_marks,$(MSHR_WB_COPY_BUILD)/test_wb_copy,tb_wb_copy) \
	for test in $(MSHR_TESTS); do \
	  seeds="$(MSHR_SEED)"; \
	  case " $(MSHR_SEEDED_TESTS) " in *" $$test "*) seeds="$(MSHR_RANDOM_SEEDS)";; esac; \
	  case $$test in random*) seeds="$(MSHR_RANDOM_SEEDS)";; esac; \
	  for seed in $$seeds; do \
	    log=$(MSHR_BUILD)/$$test.$$seed.log; \
	    timeout 300 $(MSHR_BUILD)/test_mshr +test=$$test +seed=$$seed +verilator+seed+$$seed $(MSHR_RUNFLAGS) > $$log 2>&1; \
	    if grep -q '%Error' $$log; then \
	      echo "FAIL unit-mshr $$test seed $$seed (assertion, see $$log)"; status=1; \
	    elif grep -q "^PASS tb_mshr" $$log; then \
	      grep "^PASS tb_mshr" $$log; \
	    else \
	      grep "^FAIL tb_mshr" $$log || echo "FAIL unit-mshr $$test seed $$seed (no result, see $$log)"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status
