# =============================================================================
# dv.mk : top-level harness build and test targets
# =============================================================================

DV_DIR      := dv
DV_BUILD    := build/dv
DV_OBJ      := $(DV_BUILD)/obj
DV_RESULTS  := $(DV_BUILD)/results
SEED        ?= 11
UNIT_TESTS  ?=
DV_JOBS     ?= 2

# =============================================================================
# RTL sources
# =============================================================================
# rtl/stv.f lists the design with packages first. Until it exists the
# packages are named first, with stv_pkg ahead of the others, and every other
# module is found by name in the unit folders.
ifneq ($(wildcard rtl/stv.f),)
DV_RTL_ARGS := -f rtl/stv.f
DV_RTL_DEPS := rtl/stv.f $(shell sed -e 's://.*::' -e '/^[-+]/d' rtl/stv.f)
else
DV_RTL_PKGS := rtl/common/stv_pkg.sv \
               $(sort $(filter-out rtl/common/stv_pkg.sv,$(wildcard rtl/*/*pkg*.sv)))
DV_RTL_DIRS := $(sort $(dir $(wildcard rtl/*/*.sv)))
DV_RTL_ARGS := $(DV_RTL_PKGS) rtl/top/stv_top.sv $(addprefix -y ,$(DV_RTL_DIRS))
DV_RTL_DEPS := $(DV_RTL_PKGS) $(wildcard rtl/*/*.sv)
endif

DV_TB_SRCS  := $(DV_DIR)/tb/stv_tb.sv
DV_CPP_SRCS := $(wildcard $(DV_DIR)/harness/*.cpp $(DV_DIR)/tests/cases/*.cpp)
DV_CPP_HDRS := $(wildcard $(DV_DIR)/harness/*.h)

# =============================================================================
# Verilator build
# =============================================================================
# RTL warnings are printed but do not stop this build: the lint target is
# where they fail, and the tests must still run on an unfinished design. The
# model is compiled at -O1, because -O2 takes several times longer to build
# and the tests are short.
DV_VFLAGS := --cc --exe --build -j $(DV_JOBS) \
             --top-module stv_tb --prefix Vstv_tb \
             --assert -Wall -Wno-fatal \
             --x-assign unique --x-initial unique \
             -CFLAGS "-std=c++17 -I$(CURDIR)/$(DV_DIR)/harness" \
             -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
             -LDFLAGS "-lpthread" \
             -O3 --output-split 20000

$(DV_BUILD)/vstv: $(DV_RTL_DEPS) $(DV_TB_SRCS) $(DV_CPP_SRCS) $(DV_CPP_HDRS) $(DV_DIR)/dv.mk
	@mkdir -p $(DV_OBJ)
	verilator $(DV_VFLAGS) -Mdir $(DV_OBJ) -o vstv \
	  $(DV_RTL_ARGS) $(DV_TB_SRCS) $(addprefix $(CURDIR)/,$(DV_CPP_SRCS)) \
	  > $(DV_BUILD)/verilator.log 2>&1 || { tail -40 $(DV_BUILD)/verilator.log; exit 1; }
	@grep -c '^%Warning' $(DV_BUILD)/verilator.log | sed 's/^/verilator warnings: /' || true
	cp $(DV_OBJ)/vstv $@

vstv: $(DV_BUILD)/vstv
	ln -sf $(DV_BUILD)/vstv vstv

# The same harness with an FST trace, written when STV_TRACE names a file
$(DV_BUILD)/vstv-trace: $(DV_RTL_DEPS) $(DV_TB_SRCS) $(DV_CPP_SRCS) $(DV_CPP_HDRS) $(DV_DIR)/dv.mk
	@mkdir -p $(DV_BUILD)/trace-obj
	verilator $(DV_VFLAGS) --trace-fst --trace-structs -Mdir $(DV_BUILD)/trace-obj -o vstv-trace \
	  $(DV_RTL_ARGS) $(DV_TB_SRCS) $(addprefix $(CURDIR)/,$(DV_CPP_SRCS)) \
	  > $(DV_BUILD)/verilator-trace.log 2>&1 || { tail -40 $(DV_BUILD)/verilator-trace.log; exit 1; }
	cp $(DV_BUILD)/trace-obj/vstv-trace $@

vstv-trace: $(DV_BUILD)/vstv-trace
	ln -sf $(DV_BUILD)/vstv-trace vstv-trace

# The harness against a shell of stv_top that has its ports and stays in
# reset, to check the harness itself while the RTL does not build
$(DV_BUILD)/shell/stv_top.sv: rtl/top/stv_top.sv
	@mkdir -p $(dir $@)
	sed -n '1,/^);/p' $< > $@
	sed -n '1,/^);/p' $< | awk '/^ *output/ { n = $$NF; sub(/,$$/, "", n); \
	  print "  assign " n " = " (n == "fab_reset_o" ? "1'\''b1" : "'\''0") ";" }' >> $@
	echo endmodule >> $@

$(DV_BUILD)/vstv-shell: $(DV_BUILD)/shell/stv_top.sv $(DV_TB_SRCS) $(DV_CPP_SRCS) $(DV_CPP_HDRS) $(DV_DIR)/dv.mk
	@mkdir -p $(DV_BUILD)/shell-obj
	verilator $(DV_VFLAGS) -Mdir $(DV_BUILD)/shell-obj -o vstv-shell \
	  rtl/common/stv_pkg.sv $(DV_BUILD)/shell/stv_top.sv $(DV_TB_SRCS) \
	  $(addprefix $(CURDIR)/,$(DV_CPP_SRCS)) \
	  > $(DV_BUILD)/verilator-shell.log 2>&1 || { tail -40 $(DV_BUILD)/verilator-shell.log; exit 1; }
	cp $(DV_BUILD)/shell-obj/vstv-shell $@

vstv-shell: $(DV_BUILD)/vstv-shell

.PHONY: vstv vstv-shell vstv-trace

# =============================================================================
# Test list
# =============================================================================
# Each test runs as its own target so that make -j spreads them over the
# cores. A test writes one PASS or FAIL line into its result file, and a test
# that cannot run (no binary, a crash, the wall-clock limit) is a FAIL.
DV_TESTS := $(shell sed -e 's/\#.*//' $(DV_DIR)/tests/test_list.txt 2>/dev/null | awk 'NF {print $$1}')
DV_TEST_TIMEOUT ?= 420
# A unit target builds its own testbenches one after another before it runs
DV_UNIT_TIMEOUT ?= 900
DV_TEST_JOBS    ?= $(shell nproc)

DV_ALL_RESULTS := $(foreach t,$(DV_TESTS),$(DV_RESULTS)/$(t).result) \
                  $(foreach u,$(UNIT_TESTS),$(DV_RESULTS)/unit.$(u).result)

$(DV_RESULTS)/unit.%.result: FORCE
	@mkdir -p $(DV_RESULTS)
	@$(DV_DIR)/scripts/run_unit.sh $* $(DV_UNIT_TIMEOUT) $@ > /dev/null

$(DV_RESULTS)/%.result: FORCE
	@mkdir -p $(DV_RESULTS)
	@$(DV_DIR)/scripts/run_test.sh $(DV_BUILD)/vstv $* $(SEED) $(DV_TEST_TIMEOUT) $@ > /dev/null

# A failed build removes the old binary, so that no test runs a stale one
test:
	@rm -rf $(DV_RESULTS)
	@$(MAKE) --no-print-directory vstv || { rm -f $(DV_BUILD)/vstv; echo "vstv did not build"; }
	@$(MAKE) --no-print-directory -k -j$(DV_TEST_JOBS) $(DV_ALL_RESULTS) SEED=$(SEED) || true
	@$(DV_DIR)/scripts/summarize.sh $(DV_DIR)/known_failures.txt $(DV_ALL_RESULTS)

.PHONY: test FORCE
FORCE:
