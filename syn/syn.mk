# =============================================================================
# syn.mk : synthesis and layout through the OpenROAD flow
# =============================================================================

SYN_WORK   ?= build/syn
SYN_CORES  ?= 2
SYN_CONFIG := $(abspath syn/config.mk)

# Reduced configuration for layout, selected by a define in stv_pkg
SYN_PNR_DEFINES ?= -DSTV_LAYOUT

# The flow's goals (finish, then the timing run) must run in order, so its
# make never takes jobs from the jobserver of make pnr.
SYN_FLOW = env TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $$FLOW_HOME \
             DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES)

SYN_TIMING = run RUN_SCRIPT=$(abspath syn/synth_timing.tcl)

.PHONY: synth synth-layout synth-budget pnr pnr-subunits pnr-table synth-bank syn-flow-check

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
PNR_UNITS  ?= abt snp ras tag wb fab sig txs
PNR_PARAMS := Cfg stv_pkg::StvLayoutCfg

# stv_snp carries whole lines on its ports, and at the default utilization
# its die edge holds 2,208 pin positions for 2,891 pins, so it gets a larger die.
PNR_UTILIZATION_snp := 20

# stv_data_scrub carries whole lines on its ports: 2,089 pins need a die edge
# of 200.5 um, against 161.4 um at the default utilization
PNR_UTILIZATION_data_scrub := 25

# A load pipe has 2,690 pins. Its die edge holds 2,492 pin positions at the
# default utilization, and 2,656 at 35%.
PNR_UTILIZATION_req_load_pipe0 := 30
PNR_UTILIZATION_req_load_pipe1 := 30

# stv_sig at the default utilization leaves no legal site for a hold buffer
# in the detailed placement of clock tree synthesis (DPL-0036)
PNR_UTILIZATION_sig := 30

# stv_mshr_install has 3,376 pins against 2,788 pin positions at the default
# utilization, and about 3,940 at 20%
PNR_UTILIZATION_mshr_install := 20

# Flow call of one unit: work folder, then unit name
pnr_flow = $(SYN_FLOW) WORK_HOME=$(abspath $(1)) \
             DESIGN_NAME=$(or $(PNR_DESIGN_$(2)),stv_$(2)) \
             STV_DEFINES="$(SYN_PNR_DEFINES)" \
             STV_TOP_PARAMS="$(filter-out none,$(or $(PNR_PARAMS_$(2)),$(PNR_PARAMS)))" \
             $(if $(PNR_UTILIZATION_$(2)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(2)))

# Every unit and submodule is laid out, also after one of them fails, and the
# run fails when any layout misses or leaves a figure out. PNR_JOBS layouts
# run at once, each on SYN_CORES cores. A large unit peaks at about 9 GB.
PNR_JOBS ?= 2
PNR_ALL   = $(PNR_UNITS) $(PNR_SUBUNITS)

pnr: syn-flow-check
	@status=0; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_ALL)) || status=1; \
	  python3 syn/summary.py $(SYN_WORK)/pnr check $(PNR_ALL) || status=1; \
	  if [ $$status -ne 0 ]; then echo "FAIL pnr"; exit 1; fi; \
	  echo "PASS pnr"

# The wall time is removed first, so that a run that fails leaves its unit
# without figures in the layout table instead of with those of an older run.
pnr-%: syn-flow-check
	@mkdir -p $(SYN_WORK)/pnr/$*
	@rm -f $(SYN_WORK)/pnr/$*/wall_seconds
	@echo "pnr-$*: log in $(SYN_WORK)/pnr/$*/flow.log"
	@start=$$(date +%s); \
	  $(call pnr_flow,$(SYN_WORK)/pnr/$*,$*) \
	    finish run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) \
	    > $(SYN_WORK)/pnr/$*/flow.log 2>&1 \
	    || { tail -30 $(SYN_WORK)/pnr/$*/flow.log; echo "FAIL pnr-$*"; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > $(SYN_WORK)/pnr/$*/wall_seconds
	@python3 syn/summary.py $(SYN_WORK)/pnr/$* pnr

# Synthesis and timing of one unit as pnr-NAME sets it up, without layout
synth-unit-%: syn-flow-check
	@mkdir -p $(SYN_WORK)/unit/$*
	@echo "synth-unit-$*: log in $(SYN_WORK)/unit/$*/flow.log"
	@$(call pnr_flow,$(SYN_WORK)/unit/$*,$*) synth $(SYN_TIMING) \
	  > $(SYN_WORK)/unit/$*/flow.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/unit/$*/flow.log; echo "FAIL synth-unit-$*"; exit 1; }
	@python3 syn/summary.py $(SYN_WORK)/unit/$* synth

# -----------------------------------------------------------------------------
# One unit alone at the default configuration, against its port budgets
# -----------------------------------------------------------------------------

# The SDC gives a unit's outputs to other units a 70% output delay and the
# splits of syn/budgets.tcl, so that the budgets of all units compose. The
# parameters are those of pnr-NAME with the default configuration.
BUDGET_UNITS ?= req data tag txs abt sig mshr wb fab snp ras

budget_params = $(subst StvLayoutCfg,StvDefaultCfg,$(or $(PNR_PARAMS_$(1)),$(PNR_PARAMS)))

synth-budget-%: syn-flow-check
	@mkdir -p $(SYN_WORK)/budget/$*
	@echo "synth-budget-$*: log in $(SYN_WORK)/budget/$*/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_WORK)/budget/$*) \
	  DESIGN_NAME=$(or $(PNR_DESIGN_$*),stv_$*) STV_DEFINES= \
	  STV_TOP_PARAMS="$(call budget_params,$*)" synth $(SYN_TIMING) \
	  > $(SYN_WORK)/budget/$*/flow.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/budget/$*/flow.log; echo "FAIL synth-budget-$*"; exit 1; }
	@python3 syn/summary.py $(SYN_WORK)/budget/$* synth

synth-budget: $(addprefix synth-budget-,$(BUDGET_UNITS))

# -----------------------------------------------------------------------------
# Layout of stv_data, stv_req and stv_mshr by submodule
# -----------------------------------------------------------------------------

# The three units are above 40,000 cells at the layout configuration, so they
# are laid out by submodule with pnr-NAME, from the same config and
# constraints. The glue logic of the unit tops is not covered.
# stv_req_store_queue is left out of the list because it is laid out inside
# stv_req_store_pipe, but pnr-req_store_queue works on its own.
PNR_SUBUNITS ?= data_bank data_fix data_line_rd data_line_wr data_sched data_scrub \
                req_load_pipe0 req_load_pipe1 req_miss_table req_sdb req_store_pipe \
                mshr_file mshr_install mshr_copy mshr_fill

# Parameters other than Cfg take the expressions of the parent instance
PNR_DESIGN_data_bank       := stv_ram_1rw
PNR_PARAMS_data_bank       := Depth stv_pkg::StvLayoutCfg.Sets*stv_pkg::StvLayoutCfg.Ways/2 \
                              Width stv_pkg::CodeBits
PNR_PARAMS_data_sched      := Cfg stv_pkg::StvLayoutCfg FixSlots stv_pkg::LineReadPorts+3
PNR_DESIGN_req_load_pipe0  := stv_req_load_pipe
PNR_PARAMS_req_load_pipe0  := Cfg stv_pkg::StvLayoutCfg Port 0
PNR_DESIGN_req_load_pipe1  := stv_req_load_pipe
PNR_PARAMS_req_load_pipe1  := Cfg stv_pkg::StvLayoutCfg Port 1
PNR_PARAMS_req_miss_table  := Entries stv_pkg::StvLayoutCfg.Mshrs+stv_pkg::StvLayoutCfg.InstallEntries+2
PNR_PARAMS_req_store_queue := Depth stv_pkg::StvLayoutCfg.StoreQueueDepth

# The clean-copy engine has no parameters, which the word none stands for
PNR_PARAMS_mshr_copy       := none
PNR_DESIGN_mshr_fill       := stv_ram_1r1w
PNR_PARAMS_mshr_fill       := Depth stv_pkg::StvLayoutCfg.Mshrs+stv_pkg::StvLayoutCfg.InstallEntries \
                              Width stv_pkg::LineBits TileWriteRegs 1

pnr-subunits: $(addprefix pnr-,$(PNR_SUBUNITS))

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
