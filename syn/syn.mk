# =============================================================================
# syn.mk : synthesis and layout through the OpenROAD flow
# =============================================================================

SYN_WORK   ?= build/syn
SYN_CORES  ?= 2
SYN_CONFIG := $(abspath syn/config.mk)

# Reduced configuration for layout, selected by a define in stv_pkg
SYN_PNR_DEFINES ?= -DSTV_LAYOUT

SYN_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $$FLOW_HOME \
             DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES)

SYN_TIMING = run RUN_SCRIPT=$(abspath syn/synth_timing.tcl)

.PHONY: synth synth-layout pnr pnr-table synth-bank syn-flow-check

syn-flow-check:
	@test -n "$$FLOW_HOME" && test -f "$$FLOW_HOME/Makefile" \
	  || { echo "FAIL syn: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

# -----------------------------------------------------------------------------
# Full-size synthesis and timing
# -----------------------------------------------------------------------------

synth: syn-flow-check
	@mkdir -p $(SYN_WORK)/full
	@echo "synth: log in $(SYN_WORK)/full/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/full) synth $(SYN_TIMING) \
	  > $(SYN_WORK)/full/flow.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/full/flow.log; echo "FAIL synth"; exit 1; }
	@python3 syn/summary.py $(SYN_WORK)/full synth

# -----------------------------------------------------------------------------
# Synthesis and timing of the reduced configuration
# -----------------------------------------------------------------------------

synth-layout: syn-flow-check
	@mkdir -p $(SYN_WORK)/layout
	@echo "synth-layout: log in $(SYN_WORK)/layout/synth.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/layout) \
	  STV_DEFINES="$(SYN_PNR_DEFINES)" synth $(SYN_TIMING) \
	  > $(SYN_WORK)/layout/synth.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/layout/synth.log; echo "FAIL synth-layout"; exit 1; }
	@python3 syn/summary.py $(SYN_WORK)/layout synth

# -----------------------------------------------------------------------------
# Layout of the reduced configuration, one unit at a time
# -----------------------------------------------------------------------------

# Each unit is laid out as its own top level, with the layout configuration
# passed in as its Cfg parameter and the same config and constraints as the
# whole block. pnr runs every unit of the list, pnr-NAME one unit.
PNR_UNITS  ?= abt snp ras tag wb fab mshr sig txs
PNR_PARAMS := Cfg stv_pkg::StvLayoutCfg

# stv_snp carries whole lines on its ports, and at the default utilization
# its die edge holds 2,208 pin positions for 2,891 pins, so it gets a larger die.
PNR_UTILIZATION_snp := 20

pnr: $(addprefix pnr-,$(PNR_UNITS))

# The wall time is removed first, so that a run that fails leaves its unit
# without figures in the layout table instead of with those of an older run.
pnr-%: syn-flow-check
	@mkdir -p $(SYN_WORK)/pnr/$*
	@rm -f $(SYN_WORK)/pnr/$*/wall_seconds
	@echo "pnr-$*: log in $(SYN_WORK)/pnr/$*/flow.log"
	@start=$$(date +%s); \
	  $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/pnr/$*) DESIGN_NAME=stv_$* \
	    STV_DEFINES="$(SYN_PNR_DEFINES)" STV_TOP_PARAMS="$(PNR_PARAMS)" \
	    $(if $(PNR_UTILIZATION_$*),CORE_UTILIZATION=$(PNR_UTILIZATION_$*)) \
	    finish run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) \
	    > $(SYN_WORK)/pnr/$*/flow.log 2>&1 \
	    || { tail -30 $(SYN_WORK)/pnr/$*/flow.log; echo "FAIL pnr-$*"; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > $(SYN_WORK)/pnr/$*/wall_seconds
	@python3 syn/summary.py $(SYN_WORK)/pnr/$* pnr

# Layout table of every unit folder under build/syn/pnr, in list-table form
pnr-table:
	@python3 syn/summary.py $(SYN_WORK)/pnr table

# -----------------------------------------------------------------------------
# One 512x72 data bank, to check the macro tiling on its own
# -----------------------------------------------------------------------------

synth-bank: syn-flow-check
	@mkdir -p $(SYN_WORK)/bank
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/bank) DESIGN_NAME=stv_ram_1rw \
	  STV_FILES=rtl/common/stv_ram_1rw.sv synth $(SYN_TIMING) \
	  > $(SYN_WORK)/bank/flow.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/bank/flow.log; echo "FAIL synth-bank"; exit 1; }
	@python3 syn/summary.py $(SYN_WORK)/bank synth
