# =============================================================================
# harness.mk : top-level harness tests on the layout netlist
# =============================================================================

GATE_HARNESS       := $(GATE_BUILD)/harness
GATE_HARNESS_RTL   := $(GATE_BUILD)/harness-rtl
GATE_TESTS         ?= commit_basic abort_restores_image requirement_example
GATE_TEST_SEED     ?= 11
GATE_TEST_TIMEOUT  ?= 3600
GATE_JOBS          ?= 2

# -----------------------------------------------------------------------------
# Testbench top
# -----------------------------------------------------------------------------

# The harness top is taken as it is, except that stv_top is instantiated
# without its Cfg parameter. The netlist has no parameters, and the RTL then
# takes StvBuildCfg, which is the layout configuration under STV_LAYOUT.
$(GATE_BUILD)/stv_tb.sv: $(DV_TB_SRCS)
	@mkdir -p $(dir $@)
	@perl -0pe 's/stv_top\s*#\(\s*\.Cfg\(StvDefaultCfg\)\s*\)\s*u_dut/stv_top u_dut/' $< > $@
	@grep -q "^  stv_top u_dut (" $@ \
	  || { rm -f $@; echo "FAIL gate-harness: stv_top instance of $< not found"; exit 1; }

# -----------------------------------------------------------------------------
# Flat netlist
# -----------------------------------------------------------------------------

# Verilator 5.052 did not finish on the hierarchical netlist with the ASAP7
# Verilog cell models (stopped after 35 minutes in one loop), so the cells are
# replaced by their functions from the TT Liberty files and the netlist is
# flattened in yosys first. The macros stay as instances of the RAM models.
# A cell without a function (the clock gates) is left out of the library, so
# hierarchy -check stops the run if the netlist uses one.
GATE_LIB_DIR  = $$FLOW_HOME/platforms/asap7/lib/NLDM
GATE_LIBS     = $(addprefix $(GATE_LIB_DIR)/, \
                  asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
                  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
                  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
                  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz)
GATE_MACRO_LIBS = $(addprefix $(GATE_LIB_DIR)/,fakeram_32x46.lib fakeregfile_32x46.lib)

$(GATE_NETLIST):
	@echo "FAIL gate-harness: no netlist $@, run make synth-layout first"; exit 1

$(GATE_HARNESS)/stv_top_flat.v: $(GATE_NETLIST)
	@mkdir -p $(dir $@)
	@echo "gate-harness: flattening, log in $(GATE_HARNESS)/flatten.log"
	@start=$$(date +%s); \
	  yosys -q -l $(GATE_HARNESS)/flatten.log -p " \
	    $(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
	    $(foreach lib,$(GATE_MACRO_LIBS),read_liberty -lib $(lib);) \
	    read_verilog $(GATE_NETLIST); \
	    hierarchy -check -top stv_top; \
	    setattr -mod -unset keep_hierarchy; \
	    flatten; \
	    opt_clean; \
	    write_verilog -noattr $@.tmp" \
	  > /dev/null 2>&1 \
	  || { tail -20 $(GATE_HARNESS)/flatten.log; echo "FAIL gate-harness (flatten)"; exit 1; }; \
	  mv $@.tmp $@; \
	  echo "gate-harness: flattened in $$(( $$(date +%s) - start )) s"

# -----------------------------------------------------------------------------
# Verilator build
# -----------------------------------------------------------------------------

# Every flop and macro word starts random
GATE_VFLAGS := --cc --exe --build -j $(GATE_JOBS) \
               --top-module stv_tb --prefix Vstv_tb \
               --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique \
               -DSTV_LAYOUT -DSTV_ASAP7 \
               -CFLAGS "-std=c++17 -I$(CURDIR)/$(DV_DIR)/harness" \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
               -LDFLAGS "-lpthread" \
               --output-split 20000

GATE_HARNESS_CPP = $(addprefix $(CURDIR)/,$(DV_CPP_SRCS))

GATE_HARNESS_DEPS = $(GATE_BUILD)/stv_tb.sv rtl/common/stv_pkg.sv $(GATE_MACROS) \
                    $(DV_CPP_SRCS) $(DV_CPP_HDRS) $(DV_DIR)/gate/harness.mk

.PHONY: gate-harness gate-harness-rtl

$(GATE_HARNESS)/vstv-gate: $(GATE_HARNESS)/stv_top_flat.v $(GATE_HARNESS_DEPS) | syn-flow-check
	@echo "gate-harness: building, log in $(GATE_HARNESS)/verilator.log"
	@start=$$(date +%s); \
	  /usr/bin/time -v verilator $(GATE_VFLAGS) -Mdir $(GATE_HARNESS)/obj -o vstv-gate \
	    rtl/common/stv_pkg.sv $(GATE_BUILD)/stv_tb.sv $(GATE_HARNESS)/stv_top_flat.v \
	    $(GATE_MACROS) $(GATE_HARNESS_CPP) \
	    > $(GATE_HARNESS)/verilator.log 2>&1 \
	    || { tail -30 $(GATE_HARNESS)/verilator.log; echo "FAIL gate-harness (build)"; exit 1; }; \
	  echo "gate-harness: built in $$(( $$(date +%s) - start )) s, peak memory" \
	    "$$(awk '/Maximum resident/ { printf "%.1f GB", $$NF / 1048576 }' $(GATE_HARNESS)/verilator.log)"
	@cp $(GATE_HARNESS)/obj/vstv-gate $@

$(GATE_HARNESS_RTL)/vstv-gate: $(GATE_HARNESS_DEPS) $(DV_RTL_DEPS)
	@mkdir -p $(GATE_HARNESS_RTL)
	@verilator $(GATE_VFLAGS) -Mdir $(GATE_HARNESS_RTL)/obj -o vstv-gate \
	  -f $(RTL_F) $(GATE_BUILD)/stv_tb.sv $(GATE_MACROS) $(GATE_HARNESS_CPP) \
	  > $(GATE_HARNESS_RTL)/verilator.log 2>&1 \
	  || { tail -30 $(GATE_HARNESS_RTL)/verilator.log; echo "FAIL gate-harness-rtl (build)"; exit 1; }
	@cp $(GATE_HARNESS_RTL)/obj/vstv-gate $@

# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------

# Each test leaves its result line and log in the build folder, and its wall
# time is printed. A test that cannot run is a failure.
define gate_harness_run
	@failed=0; for test in $(GATE_TESTS); do \
	  start=$$(date +%s); \
	  line=$$($(DV_DIR)/scripts/run_test.sh $(1)/vstv-gate $$test $(GATE_TEST_SEED) \
	          $(GATE_TEST_TIMEOUT) $(1)/$$test.result); \
	  echo "$(2): $$line ($$(( $$(date +%s) - start )) s)"; \
	  case "$$line" in PASS*) ;; *) failed=1 ;; esac; \
	done; \
	[ $$failed -eq 0 ] && echo "PASS $(2)" || { echo "FAIL $(2)"; exit 1; }
endef

gate-harness: $(GATE_HARNESS)/vstv-gate
	$(call gate_harness_run,$(GATE_HARNESS),gate-harness)

gate-harness-rtl: $(GATE_HARNESS_RTL)/vstv-gate
	$(call gate_harness_run,$(GATE_HARNESS_RTL),gate-harness-rtl)
