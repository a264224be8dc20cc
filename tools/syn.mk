# Synthesis, timing and layout with gatesyn and laypnr

# Keep the including Makefile's default goal
syn_default_goal := $(.DEFAULT_GOAL)

SYN_BUILD = $(BUILD)/syn
PNR_BUILD = $(BUILD)/pnr
SYN_CONFIG := syn/config.mk
SYN_PLATFORM_ENV = $(SYN_BUILD)/platform.env
PNR_PLATFORM_ENV = $(PNR_BUILD)/platform.env
SYN_UNIT_PARAMS := SETS=256 NUM_SLICES=2
SYN_UNITS ?= apl_ingress apl_tagpipe apl_home apl_trk apl_data apl_amo apl_mem apl_evict apl_stash apl_maint apl_regs apl_slice
LAYPNR ?= /usr/local/bin/laypnr

# Macro models, for lint only, and the macros that they stand for
SYN_MODELS = $(filter-out +% -%,$(shell sed 's://.*::' rtl/sim.f))
SYN_MACROS = $(basename $(notdir $(SYN_MODELS)))

# One synthesis run, with reset recovery left to layout before placement
SYN_RUN_WITH = SYN_ENV=$(abspath $(1)) \
	SYN_SDC="$(abspath syn/apl.sdc syn/apl_unplaced.sdc)" \
	SYN_MODELS="$(SYN_MODELS)" \
	tools/syn_run
SYN_RUN = $(call SYN_RUN_WITH,$(SYN_PLATFORM_ENV))

# The stock flow, kept apart from this make's own flags and variables
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(SYN_CONFIG))
SYN_FLOW_VARS := WC_LIB_FILES BC_LIB_FILES ADDITIONAL_LEFS TECH_LEF SC_LEF SET_RC_TCL RCX_RULES DONT_USE_CELLS \
	VERILOG_DEFINES VERILOG_TOP_PARAMS DESIGN_NAME RESULTS_DIR LOG_DIR

# A unit's own file list, beside the common one; the slice and top take the whole design
syn_lists = $(if $(filter apl_slice apl_llc,$(1)),rtl/apl_llc.f,rtl/common.f rtl/$(word 1,$(subst _, ,$(patsubst apl_%,%,$(1)))).f)

.PHONY: synth synth-unit synth-units pnr

# Read the platform's settings through the layout configuration
# Synthesis reads every macro that the RAM wrappers can tile, for any size.
# Layout reads the macros that the configuration lists, so a slice that
# needs another one stops at synthesis.
syn_read_flow = \
	mkdir -p $(@D); \
	echo "syn: platform settings from $(SYN_CONFIG)"; \
	test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }; \
	$(SYN_FLOW) $(1) $(addprefix print-,$(SYN_FLOW_VARS)) | sed -n 's/^\([A-Z_]*\): *\(.*[^ ]\) *$$/\1="\2"/p' >$@.tmp; \
	for name in $(SYN_FLOW_VARS); do \
	  grep -q "^$$name=" $@.tmp || { echo "syn: the flow gave no $$name" >&2; rm -f $@.tmp; exit 1; }; \
	done; \
	mv $@.tmp $@

$(SYN_PLATFORM_ENV): $(SYN_CONFIG) rtl/sim.f tools/syn.mk
	@$(call syn_read_flow,APL_MACROS="$(SYN_MACROS)")

$(PNR_PLATFORM_ENV): $(SYN_CONFIG) tools/syn.mk
	@$(call syn_read_flow,)

# Full default design
synth: $(SYN_PLATFORM_ENV)
	$(SYN_RUN) apl_llc $(SYN_BUILD)/apl_llc "rtl/apl_llc.f" ""

# One unit at the test size, as in make synth-unit UNIT=apl_tagpipe
synth-unit: $(SYN_PLATFORM_ENV)
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit, as in UNIT=apl_tagpipe" >&2; exit 2; }
	$(SYN_RUN) $(UNIT) $(SYN_BUILD)/unit/$(UNIT) "$(call syn_lists,$(UNIT))" "$(SYN_UNIT_PARAMS)"

# Every unit, then one table
synth-units: $(SYN_PLATFORM_ENV)
	@failed=""; \
	$(foreach unit,$(SYN_UNITS),$(SYN_RUN) $(unit) $(SYN_BUILD)/unit/$(unit) "$(call syn_lists,$(unit))" "$(SYN_UNIT_PARAMS)" || failed="$$failed $(unit)"; ) \
	python3 tools/syn_summary.py --table $(addprefix $(SYN_BUILD)/unit/,$(SYN_UNITS)) | tee $(SYN_BUILD)/units.txt; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed" >&2; exit 1; fi

# Layout sign-off settings
# The gate-level test is one top-level test of make test, run on a netlist of
# apl_llc at the testbench's size, because the slice number is a parameter
# that the slice netlist has built in.
PNR_GATES_SUITE := transitions
PNR_GATES_TEST := test_read_unique_rows
PNR_EQUIV_BUDGET ?= 4500
PNR_SIM_TIMEOUT ?= 7200
PNR_STEPS := synth layout signoff gates reset-x equiv
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: $(addprefix pnr-,$(PNR_STEPS)) pnr-check

# File list of a netlist with its cell and macro models
# $(call pnr_netlist_list,netlist,list file)
pnr_netlist_list = \
	mkdir -p $(dir $(2)); \
	{ echo "+incdir+$(abspath rtl/include)"; \
	  echo "$(abspath $(1))"; \
	  for model in $(ASAP7_CELL_MODELS) $(abspath $(SYN_MODELS)); do echo "$$model"; done; } >$(2)

# One slice through synthesis, layout and every sign-off check
# Each step runs even when an earlier check fails, so that one run reports
# them all; only a failed synthesis or layout stops it. The gate-level test
# needs neither, so it runs beside them, with its output in gates.log, and
# the reset and equivalence checks wait for it.
pnr: $(PNR_PLATFORM_ENV)
	@mkdir -p $(PNR_BUILD); rm -f $(PNR_BUILD)/steps.txt; \
	pnr_step() { \
	  local start=$$(date +%s) status=0; \
	  $(MAKE) --no-print-directory pnr-$$1 || status=$$?; \
	  echo "$$1 $$(($$(date +%s) - start)) $$status" >>$(PNR_BUILD)/steps.txt; \
	  return $$status; \
	}; \
	pnr_stop() { \
	  local child; \
	  for child in $$(pgrep -P $$1); do pnr_stop $$child; done; \
	  kill $$1 2>/dev/null || true; \
	}; \
	echo "pnr: gate-level test started beside layout, log in $(PNR_BUILD)/gates.log"; \
	pnr_step gates >$(PNR_BUILD)/gates.log 2>&1 & gates_pid=$$!; \
	for step in synth layout; do \
	  status=0; pnr_step $$step || status=$$?; \
	  if [ $$status -ne 0 ]; then \
	    echo "pnr: $$step failed with status $$status, stopping the gate-level test" >&2; \
	    pnr_stop $$gates_pid; wait $$gates_pid || true; exit $$status; \
	  fi; \
	done; \
	pnr_step signoff || true; \
	wait $$gates_pid || true; \
	echo "pnr: gate-level test done"; \
	for step in reset-x equiv; do pnr_step $$step || true; done; \
	$(MAKE) --no-print-directory pnr-check

# Synthesis of the slice, keeping the stages for the equivalence check
pnr-synth: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	params=$$(echo $$VERILOG_TOP_PARAMS | xargs -n 2 | tr ' ' '=' | xargs); \
	status=0; \
	SYN_STAGES=1 $(call SYN_RUN_WITH,$(PNR_PLATFORM_ENV)) $$DESIGN_NAME $(PNR_BUILD)/synth "rtl/apl_llc.f" "$$params" || status=$$?; \
	if [ $$status -eq 3 ]; then echo "pnr: synthesis misses setup, layout goes on and decides"; \
	elif [ $$status -ne 0 ]; then exit $$status; fi

# The stock flow on laypnr
# A hook has laypnr keep the virtual port clock aligned with the clock tree.
pnr-layout: $(PNR_PLATFORM_ENV)
	@set -o pipefail; source $(PNR_PLATFORM_ENV); \
	rm -rf $(PNR_BUILD)/flow; mkdir -p $(PNR_BUILD)/flow; \
	echo "pnr: stock flow on $$DESIGN_NAME, log in $(PNR_BUILD)/flow.log"; \
	cd $(PNR_BUILD)/flow && $(SYN_FLOW) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD))/synth/$$DESIGN_NAME.v \
	  OPENROAD_EXE=$(LAYPNR) \
	  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) \
	  NUM_CORES=$$(nproc) \
	  finish 2>&1 | tee $(abspath $(PNR_BUILD))/flow.log | awk '/^(Running|\[ERROR)/ { print; fflush() }'

# Wires and timing of the routed slice at both corners
pnr-signoff: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	echo "pnr: sign-off of the routed $$DESIGN_NAME"; \
	rm -f $(PNR_BUILD)/signoff.rpt; \
	for corner in WC BC; do \
	  libs=WC_LIB_FILES; [ $$corner = BC ] && libs=BC_LIB_FILES; \
	  PNR_ODB=$(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.odb \
	  PNR_SDC=$(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.sdc \
	  PNR_OUT=$(PNR_BUILD) PNR_CORNER=$$corner PNR_LIBS="$${!libs}" \
	  SET_RC_TCL=$$SET_RC_TCL RCX_RULES=$$RCX_RULES \
	    $(LAYPNR) -exit tools/pnr_signoff.tcl >$(PNR_BUILD)/signoff_$$corner.log 2>&1 || \
	    { echo "pnr: sign-off at $$corner could not run, see $(PNR_BUILD)/signoff_$$corner.log" >&2; exit 1; }; \
	done; \
	cat $(PNR_BUILD)/signoff_WC.rpt $(PNR_BUILD)/signoff_BC.rpt >$(PNR_BUILD)/signoff.rpt

# Routed netlist against the RTL
pnr-equiv: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	params=$$(echo $$VERILOG_TOP_PARAMS | xargs -n 2 | tr ' ' '=' | xargs); \
	tools/pnr_equiv $$DESIGN_NAME $(PNR_BUILD)/equiv $(PNR_BUILD)/synth/$$DESIGN_NAME.v $(PNR_BUILD)/synth/stages \
	  $(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.v "rtl/apl_llc.f" "$$params" "$${VERILOG_DEFINES//-D/}" "$$WC_LIB_FILES" \
	  $(PNR_EQUIV_BUDGET)

# apl_llc at the testbench's size, then one top-level test on its netlist
pnr-gates: $(PNR_PLATFORM_ENV)
	@rm -rf $(PNR_BUILD)/gates; mkdir -p $(PNR_BUILD)/gates; \
	start=$$(date +%s); synth_status=0; test_status=not_run; \
	$(call SYN_RUN_WITH,$(PNR_PLATFORM_ENV)) apl_llc $(PNR_BUILD)/gates/synth "rtl/apl_llc.f" "$(SYN_UNIT_PARAMS)" || synth_status=$$?; \
	if [ $$synth_status -eq 0 ] || [ $$synth_status -eq 3 ]; then \
	  $(call pnr_netlist_list,$(PNR_BUILD)/gates/synth/apl_llc.v,$(PNR_BUILD)/gates/netlist.f); \
	  echo "pnr: $(PNR_GATES_SUITE).$(PNR_GATES_TEST) on the apl_llc netlist"; \
	  test_status=0; \
	  $(PYTHON) dv/run_tests.py $(PNR_GATES_SUITE) --netlist $(PNR_BUILD)/gates/netlist.f \
	    --filter '\.$(PNR_GATES_TEST)$$' --timeout $(PNR_SIM_TIMEOUT) --jobs 1 \
	    --build $(PNR_BUILD)/gates/test --wrapper tools/sim_cocotb_gates 2>&1 | tee $(PNR_BUILD)/gates/test.log || test_status=$$?; \
	fi; \
	{ echo "step gate_test"; echo "test $(PNR_GATES_SUITE).$(PNR_GATES_TEST)"; \
	  echo "synthesis_status $$synth_status"; echo "status $$test_status"; \
	  echo "seconds $$(($$(date +%s) - start))"; } >$(PNR_BUILD)/gates/result.txt

# Reset from unknown state, on the routed slice and on the apl_llc netlist
pnr-reset-x: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	$(call pnr_netlist_list,$(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.v,$(PNR_BUILD)/reset_x/slice.f); \
	$(call pnr_netlist_list,$(PNR_BUILD)/gates/synth/apl_llc.v,$(PNR_BUILD)/reset_x/llc.f); \
	tools/pnr_reset_x apl_reset_x_slice_tb $(PNR_BUILD)/reset_x/slice.f $(PNR_BUILD)/reset_x/slice $(PNR_SIM_TIMEOUT); \
	tools/pnr_reset_x apl_reset_x_llc_tb $(PNR_BUILD)/reset_x/llc.f $(PNR_BUILD)/reset_x/llc $(PNR_SIM_TIMEOUT)

# One verdict from every report
pnr-check: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	python3 tools/pnr_check.py $(PNR_BUILD) $(PNR_BUILD)/flow/$$LOG_DIR $(PNR_GATES_SUITE).$(PNR_GATES_TEST) \
	  $(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.sdc

.DEFAULT_GOAL := $(syn_default_goal)
