# =============================================================================
# gate.mk : gate-level simulation of the layout build netlist in Icarus
# =============================================================================

GATE_BUILD   := build/gate
GATE_NETLIST ?= $(SYN_WORK)/layout/results/asap7/stv_top/base/1_2_yosys.v
GATE_CELLS    = $(addprefix $$FLOW_HOME/platforms/asap7/verilog/stdcell/, \
                  asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
                  asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_OA_RVT_TT_201020.v)

# The platform's own macro models write by OR-ing the new word into the old
# one, so the macros are simulated with the models of the RAM unit tests.
GATE_MACROS  := $(wildcard dv/unit/ram/macros/*.sv)

.PHONY: gate gate-rtl

# The netlist is taken from make synth-layout, which is run first if needed
gate: syn-flow-check
	@mkdir -p $(GATE_BUILD)
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory synth-layout
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@iverilog -g2012 -s tb_gate -o $(GATE_BUILD)/tb_gate.vvp \
	  dv/gate/tb_gate.sv $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) \
	  > $(GATE_BUILD)/iverilog.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/iverilog.log; echo "FAIL gate (build)"; exit 1; }
	@vvp -n $(GATE_BUILD)/tb_gate.vvp > $(GATE_BUILD)/sim.log 2>&1; \
	  status=$$?; grep "^gate:\|^ERROR\|PASS\|FAIL" $(GATE_BUILD)/sim.log; \
	  grep -q "^PASS gate" $(GATE_BUILD)/sim.log && [ $$status -eq 0 ] \
	  || { echo "FAIL gate (simulation, log in $(GATE_BUILD)/sim.log)"; exit 1; }

# The same testbench on the RTL of the layout build, to check the testbench
gate-rtl:
	@mkdir -p $(GATE_BUILD)/rtl
	@verilator --binary --timing --timescale 1ns/1ps --assert -j 2 \
	  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -DSTV_LAYOUT \
	  -f $(RTL_F) dv/gate/tb_gate.sv --top-module tb_gate \
	  --Mdir $(GATE_BUILD)/rtl -o tb_gate -CFLAGS "-O1" \
	  > $(GATE_BUILD)/rtl.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/rtl.log; echo "FAIL gate-rtl (build)"; exit 1; }
	@$(GATE_BUILD)/rtl/tb_gate +verilator+rand+reset+2

include dv/gate/harness.mk
